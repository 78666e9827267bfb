// Scheduler stages A and B: the bucket and group recurrence
//
// Stage A takes B and the counters from the write-back two cycles ahead when
// it is the same stream, and G from the group state, which forwards it the
// same way. It forms S, F and the three candidates for the new B. Stage B
// picks E as the modular maximum of max(a, G) and S, applies the burst,
// residence and descriptor credit checks and loads the write-back registers.
// Multicast copies that follow a resolved copy reuse its E and verdict.
module nat_sched_update
  import nat_pkg::sched_types;
#(
    parameter int unsigned NUM_STREAMS = nat_pkg::NUM_STREAMS,
    parameter int unsigned NUM_GROUPS = nat_pkg::NUM_GROUPS,
    parameter int unsigned NUM_DESCRIPTORS = nat_pkg::NUM_DESCRIPTORS,
    parameter int unsigned QUEUE_W = 7,
    localparam int unsigned STREAM_W = nat_pkg::width_of(NUM_STREAMS),
    localparam int unsigned GROUP_W = nat_pkg::width_of(NUM_GROUPS),
    localparam int unsigned COUNT_W = $clog2(NUM_DESCRIPTORS + 1),
    localparam type sa_token_t = sched_types#(QUEUE_W, STREAM_W, GROUP_W)::sa_token_t,
    localparam type sw_token_t = sched_types#(QUEUE_W, STREAM_W, GROUP_W)::sw_token_t
) (
    input logic clk,
    input logic rst_n,
    input logic gate_force,

    // Stage A token
    input logic sa_valid,
    input logic [STREAM_W-1:0] sa_stream_next,
    input sa_token_t sa_token,

    // Group time and residence check in stage A, group index ahead of W
    nat_group_if.sched group,

    // Command in flight
    input nat_pkg::stream_op_e command_op,

    // Descriptor credit
    nat_enqueue_if.sched enqueue,
    output logic [COUNT_W-1:0] credit_count,

    // Stage W token
    output logic sw_valid,
    output sw_token_t sw_token
);

  import nat_pkg::*;

  typedef sched_types#(QUEUE_W, STREAM_W, GROUP_W)::stream_row_t stream_row_t;

  logic sa_hit;
  timestamp_t sa_bucket_now;
  counter_t sa_pass_now;
  counter_t sa_discard_now;
  timestamp_t sa_start_forward;
  timestamp_t sa_start_read;
  e2f_t sa_e2f;
  timestamp_t sa_full_forward;
  timestamp_t sa_full_read;
  timestamp_t sa_start_double_forward;
  timestamp_t sa_start_double_read;
  logic sa_arrival_first;
  logic sa_group_max;

  logic sb_valid;
  logic sb_sweep;
  logic sb_command;
  logic sb_copy;
  logic sb_active;
  logic sb_mapped;
  logic sb_in_window;
  logic sb_update;
  logic [STREAM_W-1:0] sb_stream;
  logic [GROUP_W-1:0] sb_access_group;
  buffer_t sb_buffer;
  length_t sb_length;
  logic [QUEUE_W-1:0] sb_queue;
  stream_row_t sb_row;
  counter_t sb_pass_next;
  counter_t sb_discard_next;
  logic sb_burst_ok;
  logic sb_group_ok;
  logic sb_group_valid;
  logic sb_group_max;
  timestamp_t sb_deadline;
  timestamp_t sb_arrival_less_e2f;
  timestamp_t sb_start;
  timestamp_t sb_full;
  timestamp_t sb_start_double;
  timestamp_t sb_group_difference;
  timestamp_t sb_arrival_difference;
  timestamp_t sb_earliest;
  timestamp_t sb_sweep_group_time;
  logic sb_recovery_short;
  logic sb_clk;

  logic earliest_first;
  logic earliest_before_full;
  logic eligible_before_full;
  logic start_in_time;
  timestamp_t eligible_full;
  timestamp_t bucket_charged;
  logic reuse;
  logic verdict;
  timestamp_t eligible;
  logic credit_ok;
  logic kept;
  logic charged;
  logic resolves;
  logic first_write;
  logic row_write;
  logic sb_frame;

  logic [COUNT_W-1:0] credit_less;
  logic [COUNT_W-1:0] credit_more;
  logic [COUNT_W-1:0] credit_next;

  logic chain_resolved;
  logic chain_pass;
  timestamp_t chain_time;
  logic chain_clk;
  logic chain_load;
  logic sw_clk;

  // Stage A: forwarded bucket and counters. The stream compare is made a cycle
  // early between stage B and the token entering stage A, which is what the
  // write-back and stage A registers will hold.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sa_hit <= 1'b0;
    end else begin
      sa_hit <= sb_valid && row_write && sb_stream == sa_stream_next;
    end
  end

  assign sa_bucket_now = sa_hit ? sw_token.row.bucket : sa_token.row.bucket;
  assign sa_pass_now = sa_hit ? sw_token.row.pass : sa_token.row.pass;
  assign sa_discard_now = sa_hit ? sw_token.row.discard : sa_token.row.discard;

  // Both candidate buckets get their own sums, and the hit selects after the
  // 48-bit adds. Ahead of them, its fanout of over a hundred selects missed the
  // clock.
  assign sa_start_forward = time_sum(sw_token.row.bucket, sa_token.recovery, 1'b0);
  assign sa_start_read = time_sum(sa_token.row.bucket, sa_token.recovery, 1'b0);
  assign sa_e2f = bucket_e2f(sa_token.meta.sweep, sa_token.row.e2f);
  assign sa_full_forward = time_sum(sw_token.row.bucket, TIME_W'(sa_e2f), 1'b0);
  assign sa_full_read = time_sum(sa_token.row.bucket, TIME_W'(sa_e2f), 1'b0);
  assign sa_start_double_forward = time_sum(sw_token.row.bucket, sa_token.double_difference, 1'b0);
  assign sa_start_double_read = time_sum(sa_token.row.bucket, sa_token.double_difference, 1'b0);

  // max(a, G), the group left out for sweeps and invalid groups
  assign group.deadline = sa_token.deadline;
  assign sa_arrival_first = time_at_or_before(sa_token.meta.arrival, group.time_value);
  assign sa_group_max = group.time_valid & sa_arrival_first;

  nat_clock_gate #(
      .FLOPS(2 * STREAM_W + 2 * GROUP_W + BUFFER_W + LENGTH_W + QUEUE_W + RATE_W + BURST_W + E2F_W
             + 4 * COUNTER_W + 10 * TIME_W + 13)
  ) u_sb_gate (
      .clk(clk),
      .enable(sa_valid),
      .force_on(gate_force),
      .gated_clk(sb_clk)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sb_valid <= 1'b0;
    end else begin
      sb_valid <= sa_valid;
    end
  end

  always_ff @(posedge sb_clk) begin
    if (sa_valid) begin
      sb_sweep <= sa_token.meta.sweep;
      sb_command <= sa_token.meta.command;
      sb_copy <= sa_token.meta.copy;
      sb_active <= sa_token.meta.active;
      sb_mapped <= sa_token.meta.mapped;
      sb_in_window <= sa_token.meta.in_window;
      sb_update <= sa_token.meta.update;
      sb_stream <= sa_token.meta.stream;
      sb_access_group <= sa_token.meta.access_group;
      sb_buffer <= sa_token.meta.buffer;
      sb_length <= sa_token.meta.length;
      sb_queue <= sa_token.meta.queue_index;
      sb_row.enable <= sa_token.row.enable;
      sb_row.group <= sa_token.row.group;
      sb_row.rate <= sa_token.row.rate;
      sb_row.burst <= sa_token.row.burst;
      sb_row.e2f <= sa_token.row.e2f;
      sb_row.bucket <= sa_bucket_now;
      sb_row.pass <= sa_pass_now;
      sb_row.discard <= sa_discard_now;
      sb_pass_next <= sa_pass_now + 1'b1;
      sb_discard_next <= sa_discard_now + 1'b1;
      sb_burst_ok <= sa_token.burst_ok;
      sb_group_ok <= group.in_time;
      sb_group_valid <= group.time_valid;
      sb_group_max <= sa_group_max & !sa_token.meta.sweep;
      sb_deadline <= sa_token.deadline;
      sb_arrival_less_e2f <= sa_token.arrival_less_e2f;
      sb_start <= sa_hit ? sa_start_forward : sa_start_read;
      sb_full <= sa_hit ? sa_full_forward : sa_full_read;
      sb_start_double <= sa_hit ? sa_start_double_forward : sa_start_double_read;
      sb_group_difference <= time_sum(group.time_value, sa_token.difference, 1'b0);
      sb_arrival_difference <= sa_token.arrival_difference;
      sb_earliest <= (sa_group_max & !sa_token.meta.sweep) ? group.time_value
          : sa_token.meta.arrival;
      sb_sweep_group_time <= sa_group_max ? group.time_value : sa_token.meta.arrival;
      sb_recovery_short <= sa_token.recovery_short;
    end
  end

  // Stage B: E = max(max(a, G), S) and the new B
  assign earliest_first = time_at_or_before(sb_earliest, sb_start);
  assign earliest_before_full = !time_at_or_before(sb_full, sb_earliest);
  assign start_in_time = time_at_or_before(sb_start, sb_deadline);
  assign eligible_full = earliest_first ? sb_start : sb_earliest;
  assign eligible_before_full = earliest_first ? sb_recovery_short : earliest_before_full;

  always_comb begin
    if (eligible_before_full) bucket_charged = sb_start;
    else if (earliest_first) bucket_charged = sb_start_double;
    else if (sb_group_max) bucket_charged = sb_group_difference;
    else bucket_charged = sb_arrival_difference;
  end

  // Verdict, with the chain of multicast copies
  assign sb_frame = !sb_sweep && !sb_command;
  assign reuse = sb_copy & chain_resolved;
  assign verdict = reuse ? chain_pass : (sb_burst_ok & sb_group_ok & start_in_time);
  assign eligible = reuse ? chain_time : eligible_full;
  assign credit_ok = credit_count != '0;
  assign kept = sb_valid & sb_update & verdict & credit_ok;
  assign charged = kept & !reuse;
  assign resolves = !reuse & (kept | !verdict);
  assign first_write = sb_command & !sb_active;

  always_comb begin
    row_write = 1'b0;
    if (sb_update || (sb_sweep && sb_active)) begin
      row_write = 1'b1;
    end else if (sb_command) begin
      unique case (command_op)
        STREAM_OP_WRITE: row_write = 1'b1;
        STREAM_OP_ENABLE, STREAM_OP_DISABLE: row_write = sb_active;
        default: row_write = 1'b0;
      endcase
    end
  end

  assign chain_load = sb_valid & sb_frame & (!sb_copy | (!chain_resolved & sb_update & resolves));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chain_resolved <= 1'b0;
    end else if (chain_load) begin
      chain_resolved <= sb_update & resolves;
    end
  end

  nat_clock_gate #(
      .FLOPS(TIME_W + 1)
  ) u_chain_gate (
      .clk(clk),
      .enable(chain_load),
      .force_on(gate_force),
      .gated_clk(chain_clk)
  );

  always_ff @(posedge chain_clk) begin
    if (chain_load) begin
      chain_time <= eligible_full;
      chain_pass <= verdict;
    end
  end

  // Descriptor credit; the increment and decrement are formed ahead of the
  // late kept decision, which only selects
  assign credit_less = credit_count - 1'b1;
  assign credit_more = credit_count + 1'b1;

  always_comb begin
    if (kept == enqueue.credit_return) credit_next = credit_count;
    else if (kept) credit_next = credit_less;
    else credit_next = credit_more;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_count <= COUNT_W'(NUM_DESCRIPTORS);
    end else begin
      credit_count <= credit_next;
    end
  end

  assign group.write_group_next = sb_valid ? sb_access_group : sw_token.group_index;

  // Stage W registers
  nat_clock_gate #(
      .FLOPS(STREAM_W + 3 * GROUP_W + BUFFER_W + LENGTH_W + QUEUE_W + RATE_W + BURST_W + E2F_W
             + 2 * COUNTER_W + 3 * TIME_W + 13)
  ) u_sw_gate (
      .clk(clk),
      .enable(sb_valid),
      .force_on(gate_force),
      .gated_clk(sw_clk)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sw_valid <= 1'b0;
    end else begin
      sw_valid <= sb_valid;
    end
  end

  always_ff @(posedge sw_clk) begin
    if (sb_valid) begin
      sw_token.command <= sb_command;
      sw_token.stream <= sb_stream;
      sw_token.buffer <= sb_buffer;
      sw_token.length <= sb_length;
      sw_token.queue_index <= sb_queue;
      sw_token.eligibility_time <= eligible;
      sw_token.enqueue <= kept;
      sw_token.released <= sb_frame & !kept;
      sw_token.count_unconfigured <= sb_frame & !sb_active;
      sw_token.count_unmapped <= sb_frame & sb_active & !sb_mapped;
      sw_token.count_arrival <= sb_frame & sb_active & sb_mapped & !sb_in_window;
      sw_token.count_pool <= sb_update & verdict & !credit_ok;
      sw_token.row_write <= row_write;
      sw_token.row.enable <= sb_row.enable;
      sw_token.row.group <= sb_row.group;
      sw_token.row.rate <= sb_row.rate;
      sw_token.row.burst <= sb_row.burst;
      sw_token.row.e2f <= sb_row.e2f;
      if (first_write) begin
        sw_token.row.bucket  <= sb_arrival_less_e2f;
        sw_token.row.pass    <= '0;
        sw_token.row.discard <= '0;
      end else begin
        sw_token.row.bucket  <= (charged || sb_sweep) ? bucket_charged : sb_row.bucket;
        sw_token.row.pass    <= (sb_update && kept) ? sb_pass_next : sb_row.pass;
        sw_token.row.discard <= (sb_update && !kept) ? sb_discard_next : sb_row.discard;
      end
      sw_token.group_write <= charged | (sb_sweep & sb_group_valid);
      sw_token.group_index <= sb_access_group;
      sw_token.group_time <= charged ? eligible_full : sb_sweep_group_time;
      sw_token.flag_write <= sb_command & row_write;
      sw_token.response <= sb_command & (command_op != STREAM_OP_READ);
      sw_token.configured <= sb_active | (sb_command & (command_op == STREAM_OP_WRITE));
    end
  end

endmodule
