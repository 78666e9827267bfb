// Scheduler stages S2 to S5: everything that does not depend on B or G
//
// S2 takes the stream row from the RAM and merges a command's new fields,
// S3 reads the group time, looks up the residence time and starts the
// multiply, S4 ends it and forms the deadline and a - e2f, and S5 forms the
// differences that stage A adds to B and G. A write-back in S2 or S4 of an
// older token of the same stream replaces the bucket time and counters read
// from the RAM. Write-backs fall only in those two cycles of this span.
module nat_sched_prepare #(
    parameter int unsigned NUM_STREAMS = nat_pkg::NUM_STREAMS,
    parameter int unsigned NUM_GROUPS = nat_pkg::NUM_GROUPS,
    parameter int unsigned QUEUE_W = 7,
    localparam int unsigned STREAM_W = nat_pkg::width_of(NUM_STREAMS),
    localparam int unsigned GROUP_W = nat_pkg::width_of(NUM_GROUPS)
) (
    input logic clk,
    input logic rst_n,
    input logic gate_force,

    // Stage S2 token
    input logic                               s2_valid,
    input logic                               s2_sweep,
    input logic                               s2_command,
    input logic                               s2_copy,
    input logic                               s2_active,
    input logic                               s2_mapped,
    input logic                               s2_in_window,
    input logic                               s2_row_read,
    input logic                [STREAM_W-1:0] s2_stream,
    input logic                [ GROUP_W-1:0] s2_sweep_group,
    input nat_pkg::buffer_t                   s2_buffer,
    input nat_pkg::length_t                   s2_length,
    input nat_pkg::timestamp_t                s2_arrival,
    input logic                [ QUEUE_W-1:0] s2_queue,

    // Stream row read in S1
    input logic                              ram_enable,
    input logic                [GROUP_W-1:0] ram_group,
    input nat_pkg::rate_t                    ram_rate,
    input nat_pkg::burst_t                   ram_burst,
    input nat_pkg::e2f_t                     ram_e2f,
    input nat_pkg::timestamp_t               ram_bucket,
    input nat_pkg::counter_t                 ram_pass,
    input nat_pkg::counter_t                 ram_discard,

    // Command in flight
    input nat_pkg::stream_op_e               command_op,
    input nat_pkg::rate_t                    command_rate,
    input nat_pkg::burst_t                   command_burst,
    input nat_pkg::e2f_t                     command_e2f,
    input logic                [GROUP_W-1:0] command_group,
    input logic                              command_enable,

    // Row write-back in this cycle
    input logic                               snoop_write,
    input logic                [STREAM_W-1:0] snoop_stream,
    input nat_pkg::timestamp_t                snoop_bucket,
    input nat_pkg::counter_t                  snoop_pass,
    input nat_pkg::counter_t                  snoop_discard,

    // Residence time lookup and group read, stage S3
    output logic          [GROUP_W-1:0] mrt_group,
    input  nat_pkg::mrt_t               mrt_value,
    output logic                        group_read,
    output logic          [GROUP_W-1:0] group_read_index,

    // Row of a READ command, valid in S2
    output logic                              read_response_load,
    output logic                              row_enable,
    output logic                [GROUP_W-1:0] row_group,
    output nat_pkg::rate_t                    row_rate,
    output nat_pkg::burst_t                   row_burst,
    output nat_pkg::e2f_t                     row_e2f,
    output nat_pkg::timestamp_t               row_bucket,
    output nat_pkg::counter_t                 row_pass,
    output nat_pkg::counter_t                 row_discard,

    // Stage A token
    output logic                               sa_valid,
    output logic                               sa_sweep,
    output logic                               sa_command,
    output logic                               sa_copy,
    output logic                               sa_active,
    output logic                               sa_mapped,
    output logic                               sa_in_window,
    output logic                               sa_update,
    output logic                [STREAM_W-1:0] sa_stream,
    output logic                [STREAM_W-1:0] sa_stream_next,
    output logic                [ GROUP_W-1:0] sa_access_group,
    output nat_pkg::buffer_t                   sa_buffer,
    output nat_pkg::length_t                   sa_length,
    output nat_pkg::timestamp_t                sa_arrival,
    output logic                [ QUEUE_W-1:0] sa_queue,
    output logic                               sa_enable,
    output logic                [ GROUP_W-1:0] sa_group,
    output nat_pkg::rate_t                     sa_rate,
    output nat_pkg::burst_t                    sa_burst,
    output nat_pkg::e2f_t                      sa_e2f,
    output nat_pkg::timestamp_t                sa_bucket,
    output nat_pkg::counter_t                  sa_pass,
    output nat_pkg::counter_t                  sa_discard,
    output logic                               sa_burst_ok,
    output nat_pkg::timestamp_t                sa_recovery,
    output nat_pkg::timestamp_t                sa_deadline,
    output nat_pkg::timestamp_t                sa_arrival_less_e2f,
    output nat_pkg::timestamp_t                sa_difference,
    output nat_pkg::timestamp_t                sa_double_difference,
    output nat_pkg::timestamp_t                sa_arrival_difference,
    output logic                               sa_recovery_short
);

  import nat_pkg::*;


  localparam int unsigned META_W = STREAM_W + GROUP_W + BUFFER_W + LENGTH_W + TIME_W + QUEUE_W + 8;
  localparam int unsigned ROW_W = 1 + GROUP_W + RATE_W + BURST_W + E2F_W + TIME_W + 2 * COUNTER_W;

  // Token fields carried from S3 to A
  typedef struct packed {
    logic sweep;
    logic command;
    logic copy;
    logic active;
    logic mapped;
    logic in_window;
    logic update;
    logic [STREAM_W-1:0] stream;
    logic [GROUP_W-1:0] access_group;
    buffer_t buffer;
    length_t length;
    timestamp_t arrival;
    logic [QUEUE_W-1:0] queue_index;
  } meta_t;

  typedef struct packed {
    logic enable;
    logic [GROUP_W-1:0] group;
    rate_t rate;
    burst_t burst;
    e2f_t e2f;
    timestamp_t bucket;
    counter_t pass;
    counter_t discard;
  } row_t;

  meta_t s2_meta;
  row_t s2_row;
  logic s2_hit;

  logic s3_valid;
  meta_t s3_meta;
  row_t s3_row;
  logic s3_clk;
  logic [LENGTH_W+2:0] s3_bits;
  logic s3_burst_ok;
  logic s3_burst_exact;

  logic s4_valid;
  meta_t s4_meta;
  row_t s4_row;
  mrt_t s4_mrt;
  logic s4_burst_ok;
  logic s4_burst_exact;
  logic s4_clk;
  timestamp_t s4_recovery;
  timestamp_t s4_deadline;
  timestamp_t s4_arrival_less_e2f;
  logic s4_hit;

  logic s5_valid;
  meta_t s5_meta;
  row_t s5_row;
  logic s5_burst_ok;
  logic s5_burst_exact;
  timestamp_t s5_recovery;
  timestamp_t s5_deadline;
  timestamp_t s5_arrival_less_e2f;
  logic s5_clk;
  timestamp_t s5_difference;
  timestamp_t s5_double_difference;
  timestamp_t s5_arrival_difference;

  meta_t sa_meta;
  row_t sa_row;
  logic sa_clk;

  // Stage S2: row merge and forwarding
  assign row_enable = s2_row_read & ram_enable;
  assign row_group = s2_row_read ? ram_group : '0;
  assign row_rate = s2_row_read ? ram_rate : '0;
  assign row_burst = s2_row_read ? ram_burst : '0;
  assign row_e2f = s2_row_read ? ram_e2f : '0;
  assign row_bucket = s2_row_read ? ram_bucket : '0;
  assign row_pass = s2_row_read ? ram_pass : '0;
  assign row_discard = s2_row_read ? ram_discard : '0;

  assign read_response_load = s2_valid & s2_command & (command_op == STREAM_OP_READ);

  assign s2_hit = snoop_write && snoop_stream == s2_stream;

  always_comb begin
    s2_row = '{
        enable: row_enable,
        group: row_group,
        rate: row_rate,
        burst: row_burst,
        e2f: row_e2f,
        bucket: row_bucket,
        pass: row_pass,
        discard: row_discard
    };
    if (s2_command) begin
      unique case (command_op)
        STREAM_OP_WRITE: begin
          s2_row.enable = command_enable;
          s2_row.group = command_group;
          s2_row.rate = command_rate;
          s2_row.burst = command_burst;
          s2_row.e2f = command_e2f;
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
        sweep: s2_sweep,
        command: s2_command,
        copy: s2_copy,
        active: s2_active,
        mapped: s2_mapped,
        in_window: s2_in_window,
        update: !s2_sweep && !s2_command && s2_active && s2_mapped && s2_in_window,
        stream: s2_stream,
        access_group: s2_sweep ? s2_sweep_group : s2_row.group,
        buffer: s2_buffer,
        length: s2_length,
        arrival: s2_arrival,
        queue_index: s2_queue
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

  assign group_read = s3_valid & (s3_meta.update | s3_meta.sweep);
  assign group_read_index = s3_meta.access_group;
  assign mrt_group = s3_row.group;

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
      s4_mrt <= mrt_value;
      s4_burst_ok <= s3_burst_ok | !s3_meta.update;
      s4_burst_exact <= s3_burst_exact & s3_meta.update;
    end
  end

  assign s4_deadline = time_sum(s4_meta.arrival, TIME_W'(s4_mrt) << TIME_FRAC_W, 1'b0);
  assign s4_arrival_less_e2f = time_sum(s4_meta.arrival, ~TIME_W'(s4_row.e2f), 1'b1);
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

  // A frame exactly one burst long takes L - e2f as zero, so a kept frame
  // leaves B at its own eligibility time instead of up to two LSB later.
  always_comb begin
    if (s5_burst_exact) begin
      s5_difference = '0;
      s5_double_difference = s5_recovery;
      s5_arrival_difference = s5_meta.arrival;
    end else begin
      s5_difference = time_sum(s5_recovery, ~TIME_W'(s5_row.e2f), 1'b1);
      s5_double_difference = time_sum(s5_recovery << 1, ~TIME_W'(s5_row.e2f), 1'b1);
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
      sa_meta <= s5_meta;
      sa_row <= s5_row;
      sa_burst_ok <= s5_burst_ok;
      sa_recovery <= s5_recovery;
      sa_deadline <= s5_deadline;
      sa_arrival_less_e2f <= s5_arrival_less_e2f;
      sa_difference <= s5_difference;
      sa_double_difference <= s5_double_difference;
      sa_arrival_difference <= s5_arrival_difference;
      sa_recovery_short <= s5_difference[TIME_W-1];
    end
  end

  assign sa_sweep = sa_meta.sweep;
  assign sa_command = sa_meta.command;
  assign sa_copy = sa_meta.copy;
  assign sa_active = sa_meta.active;
  assign sa_mapped = sa_meta.mapped;
  assign sa_in_window = sa_meta.in_window;
  assign sa_update = sa_meta.update;
  assign sa_stream = sa_meta.stream;
  assign sa_stream_next = s5_valid ? s5_meta.stream : sa_meta.stream;
  assign sa_access_group = sa_meta.access_group;
  assign sa_buffer = sa_meta.buffer;
  assign sa_length = sa_meta.length;
  assign sa_arrival = sa_meta.arrival;
  assign sa_queue = sa_meta.queue_index;
  assign sa_enable = sa_row.enable;
  assign sa_group = sa_row.group;
  assign sa_rate = sa_row.rate;
  assign sa_burst = sa_row.burst;
  assign sa_e2f = sa_row.e2f;
  assign sa_bucket = sa_row.bucket;
  assign sa_pass = sa_row.pass;
  assign sa_discard = sa_row.discard;

endmodule
