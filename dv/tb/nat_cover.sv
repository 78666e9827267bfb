// Cover points of the test plan, bound into the top-level testbench
`timescale 1ps / 1ps
module nat_cover
  import nat_pkg::*;
#(
    parameter int unsigned NUM_OFFERS = 16,
    parameter int unsigned HEAD_LANES = 2,
    parameter int unsigned PORT_W = 3,
    parameter int unsigned STREAM_W = 10
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input timestamp_t                              local_time,
    input longint unsigned                         now_ext,
    input logic            [       APB_ADDR_W-1:0] paddr,
    input logic                                    psel,
    input logic                                    penable,
    input logic                                    pwrite,
    input logic            [       APB_DATA_W-1:0] pwdata,
    input logic            [                  3:0] pstrb,
    input logic                                    pready,
    input logic                                    pslverr,
    input logic                                    in_valid,
    input logic                                    in_ready,
    input buffer_t                                 in_buffer,
    input length_t                                 in_length,
    input logic            [         STREAM_W-1:0] in_stream,
    input logic                                    in_class,
    input longint unsigned                         in_arrival_unwrapped,
    input logic            [       NUM_OFFERS-1:0] offer_valid,
    input logic            [       NUM_OFFERS-1:0] offer_ready,
    input logic            [NUM_OFFERS*TIME_W-1:0] offer_eligibility_time,
    input logic                                    release_valid,
    input logic                                    release_ready,
    input logic            [       HEAD_LANES-1:0] install_valid
);

  localparam int unsigned NUM_PORTS_SEEN = NUM_OFFERS / NUM_CLASSES;
  localparam longint ARRIVAL_SPAN = 64'sd1 << 40;

  // Outcome of one descriptor, classified from the reference model
  typedef enum logic [3:0] {
    OUTCOME_NONE,
    OUTCOME_UNCONFIGURED,
    OUTCOME_UNMAPPED,
    OUTCOME_ARRIVAL,
    OUTCOME_BURST,
    OUTCOME_RESIDENCE,
    OUTCOME_POOL,
    OUTCOME_KEPT_ON_ARRIVAL,
    OUTCOME_KEPT_HELD,
    OUTCOME_COPY_KEPT,
    OUTCOME_COPY_DISCARDED
  } outcome_e;

  // APB register kinds, decoded from the register map
  typedef enum logic [4:0] {
    REGION_NONE,
    REGION_IDENTITY,
    REGION_CONTROL,
    REGION_STATUS,
    REGION_SWEEP,
    REGION_POOL,
    REGION_COMMAND,
    REGION_STAGING,
    REGION_RESULT,
    REGION_GLOBAL_COUNTER,
    REGION_GROUP,
    REGION_QMAP,
    REGION_OCCUPANCY,
    REGION_OWNER,
    REGION_UNMAPPED
  } region_e;

  function automatic region_e region_of(logic [APB_ADDR_W-1:0] address);
    int unsigned offset;
    int unsigned key;
    int unsigned queue_end;
    offset = int'(address);
    queue_end = 4 * NUM_PORTS_SEEN * QUEUES_PER_PORT;
    if (offset[1:0] != 2'b00) return REGION_UNMAPPED;
    if (address == REG_ID || address == REG_VERSION) return REGION_IDENTITY;
    if (address == REG_CONTROL) return REGION_CONTROL;
    if (address == REG_STATUS) return REGION_STATUS;
    if (address == REG_SWEEP_INTERVAL) return REGION_SWEEP;
    if (address == REG_POOL_FREE) return REGION_POOL;
    if (address == REG_STREAM_COMMAND) return REGION_COMMAND;
    if (address >= REG_STREAM_RATE_LO && address <= REG_STREAM_CONFIG) return REGION_STAGING;
    if (address >= REG_STREAM_E2F_LO && address <= REG_STREAM_DISCARD) return REGION_RESULT;
    if (address >= REG_COUNT_UNCONFIGURED && address <= REG_COUNT_POOL)
      return REGION_GLOBAL_COUNTER;
    if (offset >= int'(REG_GROUP_MRT_BASE) && offset < int'(REG_GROUP_MRT_BASE) + 4 * NUM_GROUPS)
      return REGION_GROUP;
    if (address >= REG_QMAP_BASE && address < REG_QUEUE_OCCUPANCY_BASE) begin
      key = (offset - int'(REG_QMAP_BASE)) >> 2;
      if ((key >> (PORT_W + 1)) >= NUM_PORTS_SEEN) return REGION_UNMAPPED;
      if (((key >> 1) & ((1 << PORT_W) - 1)) >= NUM_PORTS_SEEN) return REGION_UNMAPPED;
      return REGION_QMAP;
    end
    if (offset >= int'(REG_QUEUE_OCCUPANCY_BASE) &&
        offset < int'(REG_QUEUE_OCCUPANCY_BASE) + queue_end)
      return REGION_OCCUPANCY;
    if (offset >= int'(REG_QUEUE_OWNER_BASE) && offset < int'(REG_QUEUE_OWNER_BASE) + queue_end)
      return REGION_OWNER;
    return REGION_UNMAPPED;
  endfunction

  function automatic int unsigned count_ones(logic [NUM_OFFERS-1:0] bits);
    count_ones = 0;
    for (int i = 0; i < NUM_OFFERS; i++) count_ones += int'(bits[i]);
  endfunction

  // Cycle-level events
  logic in_transfer;
  logic apb_done;
  logic [NUM_OFFERS-1:0] offer_transfer;
  logic [NUM_OFFERS-1:0] previous_valid = '0;
  logic [NUM_OFFERS-1:0] previous_ready = '0;
  logic previous_rst_n = 1'b0;
  logic first_cycle;
  logic offer_withdrawn;
  logic class_preempted;
  logic ready_burst;
  logic stalled_transfer;

  assign in_transfer = rst_n && in_valid && in_ready;
  assign apb_done = rst_n && psel && penable && pready;
  assign offer_transfer = rst_n ? offer_valid & offer_ready : '0;
  assign first_cycle = rst_n && !previous_rst_n;

  always_comb begin
    offer_withdrawn  = 1'b0;
    class_preempted  = 1'b0;
    stalled_transfer = 1'b0;
    for (int o = 0; o < NUM_OFFERS; o++) begin
      if (previous_valid[o] && !previous_ready[o] && !offer_valid[o]) offer_withdrawn = 1'b1;

      // A head that looks ahead of local time in 48-bit order was due more than 2^47 LSB ago
      if (offer_transfer[o] &&
          (local_time - offer_eligibility_time[o*TIME_W+:TIME_W]) >= HALF_RANGE)
        stalled_transfer = 1'b1;
    end
    for (int p = 0; p < NUM_PORTS_SEEN; p++) begin
      if (previous_valid[2*p] && !previous_ready[2*p] && !offer_valid[2*p] &&
          offer_valid[2*p+1] && !previous_valid[2*p+1])
        class_preempted = 1'b1;
    end
    ready_burst = rst_n && previous_ready == '0 && offer_ready == '1 &&
        count_ones(offer_valid) >= 2;
  end

  always @(posedge clk) begin
    previous_valid <= rst_n ? offer_valid : '0;
    previous_ready <= offer_ready;
    previous_rst_n <= rst_n;
  end

  // Handshakes
  cover_ingress_stall :
  cover property (@(posedge clk) rst_n && in_valid && !in_ready);
  cover_ingress_first_cycle :
  cover property (@(posedge clk) first_cycle && in_transfer);
  cover_apb_first_cycle :
  cover property (@(posedge clk) first_cycle && psel && !penable);
  cover_offer_held :
  cover property (@(posedge clk) rst_n && (offer_valid & ~offer_ready) != '0);
  cover_offer_withdrawn :
  cover property (@(posedge clk) rst_n && offer_withdrawn);
  cover_release_stall :
  cover property (@(posedge clk) rst_n && release_valid && !release_ready);
  cover_release_back_to_back :
  cover property (@(posedge clk) rst_n && release_valid && release_ready ##1
                  release_valid && release_ready);
  cover_ready_burst :
  cover property (@(posedge clk) ready_burst);
  cover_four_transfers :
  cover property (@(posedge clk) count_ones(offer_transfer) >= 4);

  for (genvar o = 0; o < NUM_OFFERS; o++) begin : offer
    cover_transfer :
    cover property (@(posedge clk) offer_transfer[o]);
  end

  // Class 1 taken while the model holds a due class 0 head on the same port
  logic [NUM_PORTS_SEEN-1:0] class1_taken = '0;
  logic class1_over_class0 = 1'b0;

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS_SEEN; p++) class1_taken[p] <= offer_transfer[2*p+1];
  end

  always @(negedge clk) begin
    class1_over_class0 <= 1'b0;
    if (nat_tb.model != null && class1_taken != '0) begin
      for (int p = 0; p < NUM_PORTS_SEEN; p++) begin
        if (class1_taken[p]) begin
          for (int q = p * QUEUES_PER_PORT; q < (p + 1) * QUEUES_PER_PORT; q++) begin
            if (nat_tb.model.queues[q].size() != 0 && !nat_tb.model.queue_class(
                    q
                ) && nat_tb.model.queues[q][0].due)
              class1_over_class0 <= 1'b1;
          end
        end
      end
    end
  end

  // Heads and priority
  cover_install_both_lanes :
  cover property (@(posedge clk) rst_n && install_valid == '1);
  cover_class1_over_class0 :
  cover property (@(posedge clk) class1_over_class0);
  cover_class_preempted :
  cover property (@(posedge clk) rst_n && class_preempted);
  cover_stalled_transfer :
  cover property (@(posedge clk) stalled_transfer);

  // Time
  cover_time_wrap :
  cover property (@(posedge clk) rst_n && local_time[TIME_W-1] ##1 !local_time[TIME_W-1]);
  cover_time_still :
  cover property (@(posedge clk) rst_n && in_transfer ##1 local_time == $past(local_time));

  // Reset
  cover_reset_with_ingress :
  cover property (@(posedge clk) rst_n && in_valid ##1 !rst_n);
  cover_reset_with_offer :
  cover property (@(posedge clk) rst_n && offer_valid != '0 ##1 !rst_n);
  cover_reset_with_release :
  cover property (@(posedge clk) rst_n && release_valid ##1 !rst_n);

  // Descriptor outcomes, read from the model after the testbench monitor has run
  outcome_e outcome = OUTCOME_NONE;
  logic copy_seen = 1'b0;
  logic copy_unresolved = 1'b0;
  logic same_stream_close = 1'b0;
  logic same_group_close = 1'b0;
  logic residence_exact = 1'b0;
  logic residence_one_late = 1'b0;
  logic burst_long_kept = 1'b0;
  logic window_edge_kept = 1'b0;
  logic window_edge_refused = 1'b0;
  logic future_refused = 1'b0;
  logic [1:0] class_seen = 2'd2;

  logic pending_transfer = 1'b0;
  buffer_t pending_buffer;
  length_t pending_length;
  int unsigned pending_stream;
  longint pending_arrival;
  longint pending_now;
  longint unsigned pending_cycle;
  bit pending_copy;
  logic pending_class;

  bit last_valid = 1'b0;
  buffer_t last_buffer;
  int unsigned last_stream;
  longint last_arrival;
  longint unsigned last_cycle;
  int last_group = -1;
  outcome_e chain_head = OUTCOME_NONE;
  longint unsigned cycle_count = 0;

  bit [31:0] seen_unconfigured;
  bit [31:0] seen_unmapped;
  bit [31:0] seen_arrival;
  bit [31:0] seen_pool;
  bit [31:0] seen_pass;
  bit [31:0] seen_discard;
  int unsigned next_stream;
  nat_model_pkg::nat_model_stream next_row;

  assign next_stream = int'(in_stream);

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    pending_transfer <= in_transfer;
    if (in_transfer) begin
      pending_buffer <= in_buffer;
      pending_length <= in_length;
      pending_stream <= int'(in_stream);
      pending_class <= in_class;
      pending_arrival <= longint'(in_arrival_unwrapped);
      pending_now <= longint'(now_ext);
      pending_cycle <= cycle_count;
      pending_copy <= last_valid && last_stream == int'(in_stream) && last_buffer == in_buffer &&
          last_arrival == longint'(in_arrival_unwrapped);
    end
  end

  always @(negedge clk) begin
    outcome <= OUTCOME_NONE;
    copy_seen <= 1'b0;
    copy_unresolved <= 1'b0;
    same_stream_close <= 1'b0;
    same_group_close <= 1'b0;
    residence_exact <= 1'b0;
    residence_one_late <= 1'b0;
    burst_long_kept <= 1'b0;
    window_edge_kept <= 1'b0;
    window_edge_refused <= 1'b0;
    future_refused <= 1'b0;
    class_seen <= 2'd2;
    if (pending_transfer && rst_n && nat_tb.model != null && !nat_tb.model.external_stream.exists(
            pending_stream
        )) begin
      nat_model_pkg::nat_model_stream row;
      outcome_e result;
      int group;
      longint deadline;
      longint eligibility;
      longint start;
      bit kept;
      bit discarded;
      row = nat_tb.model.streams[pending_stream];
      group = row.configured ? int'(row.group) : -1;
      kept = row.pass_count != seen_pass;
      discarded = row.discard_count != seen_discard;
      deadline = pending_arrival + (longint'(nat_tb.model.group_mrt[row.group]) << TIME_FRAC_W);
      start = row.bucket + nat_tb.model.recovery_duration(row.ns_per_bit, pending_length);

      // Outcome from whichever model counter moved
      if (nat_tb.model.unconfigured_count != seen_unconfigured) result = OUTCOME_UNCONFIGURED;
      else if (nat_tb.model.unmapped_count != seen_unmapped) result = OUTCOME_UNMAPPED;
      else if (nat_tb.model.arrival_count != seen_arrival) result = OUTCOME_ARRIVAL;
      else if (nat_tb.model.pool_count != seen_pool) result = OUTCOME_POOL;
      else if (pending_copy && chain_head inside {OUTCOME_BURST, OUTCOME_RESIDENCE,
                                                  OUTCOME_KEPT_ON_ARRIVAL, OUTCOME_KEPT_HELD})
        result = kept ? OUTCOME_COPY_KEPT : OUTCOME_COPY_DISCARDED;
      else if (discarded && 8 * int'(pending_length) > int'(row.burst)) result = OUTCOME_BURST;
      else if (discarded) result = OUTCOME_RESIDENCE;
      else if (kept && nat_tb.model.group_time[row.group] == pending_arrival)
        result = OUTCOME_KEPT_ON_ARRIVAL;
      else if (kept) result = OUTCOME_KEPT_HELD;
      else result = OUTCOME_NONE;
      outcome <= result;
      if (result != OUTCOME_NONE) class_seen <= {1'b0, pending_class};

      // Copy chains
      if (pending_copy) begin
        copy_seen <= 1'b1;
        if (!(chain_head inside {OUTCOME_BURST, OUTCOME_RESIDENCE, OUTCOME_KEPT_ON_ARRIVAL,
                                 OUTCOME_KEPT_HELD}) &&
            result inside {OUTCOME_KEPT_ON_ARRIVAL, OUTCOME_KEPT_HELD})
          copy_unresolved <= 1'b1;
      end
      if (!pending_copy || !(chain_head inside {OUTCOME_BURST, OUTCOME_RESIDENCE,
                                                OUTCOME_KEPT_ON_ARRIVAL, OUTCOME_KEPT_HELD}))
        chain_head <= result;

      // Neighbours in the pipeline, which takes a descriptor every two cycles
      if (last_valid && !pending_copy && pending_cycle - last_cycle <= 2) begin
        if (last_stream == pending_stream) same_stream_close <= 1'b1;
        else if (group >= 0 && group == last_group) same_group_close <= 1'b1;
      end

      // Boundaries
      if (result inside {OUTCOME_KEPT_ON_ARRIVAL, OUTCOME_KEPT_HELD}) begin
        eligibility = nat_tb.model.group_time[row.group];
        if (eligibility == deadline) residence_exact <= 1'b1;
        if (8 * int'(pending_length) == int'(row.burst)) burst_long_kept <= 1'b1;
        if (pending_now - pending_arrival == ARRIVAL_SPAN) window_edge_kept <= 1'b1;
      end
      if (result == OUTCOME_RESIDENCE) begin
        eligibility = (pending_arrival > start) ? pending_arrival : start;
        if (nat_tb.model.group_valid[row.group] && nat_tb.model.group_time[row.group] > eligibility)
          eligibility = nat_tb.model.group_time[row.group];
        if (eligibility == deadline + 1) residence_one_late <= 1'b1;
      end
      if (result == OUTCOME_ARRIVAL) begin
        if (pending_now - pending_arrival == ARRIVAL_SPAN + 1) window_edge_refused <= 1'b1;
        if (pending_arrival > pending_now) future_refused <= 1'b1;
      end

      last_valid   <= 1'b1;
      last_buffer  <= pending_buffer;
      last_stream  <= pending_stream;
      last_arrival <= pending_arrival;
      last_cycle   <= pending_cycle;
      last_group   <= group;
    end

    // Counters before the next descriptor reaches the model
    if (!rst_n) last_valid <= 1'b0;
    if (nat_tb.model != null) begin
      seen_unconfigured <= nat_tb.model.unconfigured_count;
      seen_unmapped <= nat_tb.model.unmapped_count;
      seen_arrival <= nat_tb.model.arrival_count;
      seen_pool <= nat_tb.model.pool_count;
      if (in_valid && in_ready && rst_n && next_stream < NUM_STREAMS) begin
        next_row = nat_tb.model.streams[next_stream];
        seen_pass <= next_row.pass_count;
        seen_discard <= next_row.discard_count;
      end
    end
  end

  covergroup frame_outcomes @(negedge clk);
    outcome_point: coverpoint outcome {
      bins unconfigured = {OUTCOME_UNCONFIGURED};
      bins unmapped = {OUTCOME_UNMAPPED};
      bins arrival = {OUTCOME_ARRIVAL};
      bins burst = {OUTCOME_BURST};
      bins residence = {OUTCOME_RESIDENCE};
      bins pool = {OUTCOME_POOL};
      bins kept_on_arrival = {OUTCOME_KEPT_ON_ARRIVAL};
      bins kept_held = {OUTCOME_KEPT_HELD};
      bins copy_kept = {OUTCOME_COPY_KEPT};
      bins copy_discarded = {OUTCOME_COPY_DISCARDED};
    }
    class_point: coverpoint class_seen {bins class_value[] = {0, 1};}
  endgroup

  frame_outcomes frame_outcomes_0 = new();

  cover_copy :
  cover property (@(posedge clk) copy_seen);
  cover_copy_unresolved_chain :
  cover property (@(posedge clk) copy_unresolved);
  cover_same_stream_back_to_back :
  cover property (@(posedge clk) same_stream_close);
  cover_same_group_back_to_back :
  cover property (@(posedge clk) same_group_close);
  cover_residence_exact :
  cover property (@(posedge clk) residence_exact);
  cover_residence_one_late :
  cover property (@(posedge clk) residence_one_late);
  cover_burst_long_kept :
  cover property (@(posedge clk) burst_long_kept);
  cover_window_edge_kept :
  cover property (@(posedge clk) window_edge_kept);
  cover_window_edge_refused :
  cover property (@(posedge clk) window_edge_refused);
  cover_future_refused :
  cover property (@(posedge clk) future_refused);

  // Register accesses
  region_e read_region = REGION_NONE;
  region_e write_region = REGION_NONE;
  logic [7:0] refusal_code = 8'd0;
  logic [2:0] command_op = 3'd0;
  logic command_refused = 1'b0;
  logic command_waited = 1'b0;
  logic command_blocked = 1'b0;
  logic qmap_waited = 1'b0;
  logic qmap_removed = 1'b0;
  logic strobe_refused = 1'b0;
  logic gate_open = 1'b0;
  logic sweep_stopped = 1'b0;
  logic rewrite_queued = 1'b0;
  int unsigned wait_cycles = 0;
  bit release_blocked = 1'b0;
  logic apb_done_seen = 1'b0;
  logic slverr_seen = 1'b0;
  logic command_write_seen = 1'b0;
  int unsigned command_stream_seen = 0;

  // Stream command codes, 0 when no command completes
  localparam logic [2:0] COMMAND_READ = 3'd1;
  localparam logic [2:0] COMMAND_WRITE = 3'd2;
  localparam logic [2:0] COMMAND_ENABLE = 3'd3;
  localparam logic [2:0] COMMAND_DISABLE = 3'd4;

  always @(posedge clk) begin
    read_region <= REGION_NONE;
    write_region <= REGION_NONE;
    command_op <= 3'd0;
    command_refused <= 1'b0;
    command_waited <= 1'b0;
    command_blocked <= 1'b0;
    qmap_waited <= 1'b0;
    qmap_removed <= 1'b0;
    strobe_refused <= 1'b0;
    gate_open <= 1'b0;
    sweep_stopped <= 1'b0;
    if (rst_n && psel && penable && !pready) begin
      wait_cycles <= wait_cycles + 1;
      if (!release_ready) release_blocked <= 1'b1;
    end
    if (apb_done) begin
      region_e region;
      wait_cycles <= 0;
      release_blocked <= 1'b0;
      region = region_of(paddr);
      if (pwrite) write_region <= region;
      else read_region <= region;
      if (pwrite && pslverr && pstrb != 4'b1111 && region != REGION_UNMAPPED)
        strobe_refused <= 1'b1;
      if (pwrite && paddr == REG_STREAM_COMMAND) begin
        command_op <= 3'(pwdata[17:16]) + 3'd1;
        command_refused <= pslverr;
        command_waited <= wait_cycles != 0;
        command_blocked <= release_blocked || !release_ready;
      end
      if (pwrite && region == REGION_QMAP && !pslverr) begin
        qmap_waited  <= wait_cycles != 0;
        qmap_removed <= !pwdata[31];
      end
      if (pwrite && paddr == REG_CONTROL && !pslverr) gate_open <= !pwdata[0] || pwdata[1];
      if (pwrite && paddr == REG_SWEEP_INTERVAL && !pslverr && pwdata[19:0] == '0)
        sweep_stopped <= 1'b1;
    end
  end

  // Refusal codes and queued frames, read from the model after its update
  always @(negedge clk) begin
    refusal_code   <= 8'd0;
    rewrite_queued <= 1'b0;
    if (nat_tb.model != null && apb_done_seen) begin
      if (slverr_seen) refusal_code <= nat_tb.model.last_error;
      if (command_write_seen && !slverr_seen) begin
        for (int q = 0; q < int'(nat_tb.model.num_queues); q++) begin
          for (int i = 0; i < nat_tb.model.queues[q].size(); i++) begin
            if (nat_tb.model.queues[q][i].stream == command_stream_seen) rewrite_queued <= 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    apb_done_seen <= apb_done;
    slverr_seen <= pslverr;
    command_write_seen <= apb_done && pwrite && paddr == REG_STREAM_COMMAND &&
        pwdata[17:16] == STREAM_OP_WRITE;
    command_stream_seen <= int'(pwdata[9:0]);
  end

  covergroup register_accesses @(posedge clk);
    read_point: coverpoint read_region {
      bins identity = {REGION_IDENTITY};
      bins control = {REGION_CONTROL};
      bins status = {REGION_STATUS};
      bins sweep = {REGION_SWEEP};
      bins pool = {REGION_POOL};
      bins command = {REGION_COMMAND};
      bins staging = {REGION_STAGING};
      bins result = {REGION_RESULT};
      bins global_counter = {REGION_GLOBAL_COUNTER};
      bins group = {REGION_GROUP};
      bins qmap = {REGION_QMAP};
      bins occupancy = {REGION_OCCUPANCY};
      bins owner = {REGION_OWNER};
      bins unmapped = {REGION_UNMAPPED};
    }
    write_point: coverpoint write_region {
      bins identity = {REGION_IDENTITY};
      bins control = {REGION_CONTROL};
      bins status = {REGION_STATUS};
      bins sweep = {REGION_SWEEP};
      bins pool = {REGION_POOL};
      bins command = {REGION_COMMAND};
      bins staging = {REGION_STAGING};
      bins result = {REGION_RESULT};
      bins global_counter = {REGION_GLOBAL_COUNTER};
      bins group = {REGION_GROUP};
      bins qmap = {REGION_QMAP};
      bins occupancy = {REGION_OCCUPANCY};
      bins owner = {REGION_OWNER};
      bins unmapped = {REGION_UNMAPPED};
    }
  endgroup

  covergroup stream_commands @(posedge clk);
    op_point: coverpoint command_op {
      bins read = {COMMAND_READ};
      bins write = {COMMAND_WRITE};
      bins enable = {COMMAND_ENABLE};
      bins disable_op = {COMMAND_DISABLE};
    }
    changing_op_point: coverpoint command_op {
      bins write = {COMMAND_WRITE};
      bins enable = {COMMAND_ENABLE};
      bins disable_op = {COMMAND_DISABLE};
    }
    refused_point: coverpoint command_refused;
    op_refused_cross: cross changing_op_point, refused_point;
  endgroup

  covergroup refusals @(negedge clk);
    code_point: coverpoint refusal_code {
      bins qmap_port = {ERROR_QMAP_PORT};
      bins qmap_owned = {ERROR_QMAP_OWNED};
      bins e2f_range = {ERROR_E2F_RANGE};
      bins mrt_range = {ERROR_MRT_RANGE};
      bins rate_zero = {ERROR_RATE_ZERO};
      bins not_configured = {ERROR_NOT_CONFIGURED};
      bins address = {ERROR_ADDRESS};
      bins strobe = {ERROR_STROBE};
      bins sweep_range = {ERROR_SWEEP_RANGE};
    }
  endgroup

  register_accesses register_accesses_0 = new();
  stream_commands stream_commands_0 = new();
  refusals refusals_0 = new();

  cover_command_wait :
  cover property (@(posedge clk) command_op != 3'd0 && command_waited);
  cover_command_release_blocked :
  cover property (@(posedge clk) command_op != 3'd0 && command_blocked);
  cover_qmap_wait :
  cover property (@(posedge clk) qmap_waited);
  cover_qmap_remove :
  cover property (@(posedge clk) qmap_removed);
  cover_strobe_refused :
  cover property (@(posedge clk) strobe_refused);
  cover_gate_open :
  cover property (@(posedge clk) gate_open);
  cover_sweep_stopped :
  cover property (@(posedge clk) sweep_stopped);
  cover_rewrite_with_frames_queued :
  cover property (@(posedge clk) rewrite_queued);

endmodule

bind nat_tb nat_cover #(
    .NUM_OFFERS(NUM_OFFERS),
    .HEAD_LANES(HEAD_LANES),
    .PORT_W(PORT_W),
    .STREAM_W(STREAM_W)
) cover_0 (
    .clk(clk),
    .rst_n(rst_n),
    .local_time(local_time),
    .now_ext(now_ext),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pready(pready),
    .pslverr(pslverr),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_buffer(in_buffer),
    .in_length(in_length),
    .in_stream(in_stream),
    .in_class(in_class),
    .in_arrival_unwrapped(in_arrival_unwrapped),
    .offer_valid(offer_valid),
    .offer_ready(offer_ready),
    .offer_eligibility_time(offer_eligibility_time),
    .release_valid(release_valid),
    .release_ready(release_ready),
    .install_valid(dut.head_bus.install_valid)
);
