// Formal harness of the descriptor manager: conservation and FIFO order
//
// Enqueues are credited as the scheduler credits them, and accepts only name a head
// that was installed and not yet accepted. The payload of every enqueue is derived
// from a per-queue sequence number, so each install must carry the next number of
// its queue. The design never looks at the payload, so this loses no generality.
module nat_formal_desc #(
    parameter int unsigned NUM_QUEUES = 4,
    parameter int unsigned NUM_STREAMS = 4,
    parameter int unsigned NUM_DESCRIPTORS = 16,
    localparam int unsigned QUEUE_W = nat_pkg::width_of(NUM_QUEUES),
    localparam int unsigned STREAM_W = nat_pkg::width_of(NUM_STREAMS),
    localparam int unsigned INDEX_W = $clog2(NUM_DESCRIPTORS),
    localparam int unsigned COUNT_W = $clog2(NUM_DESCRIPTORS + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic enqueue_valid,
    input logic [QUEUE_W-1:0] enqueue_queue,
    input logic [NUM_QUEUES-1:0] accept,
    input logic [QUEUE_W-1:0] occupancy_queue,
    input nat_pkg::timestamp_t now,
    input nat_pkg::epoch_t now_epoch
);

  import nat_pkg::*;

  localparam int unsigned LANES = 2;
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned TOTAL_W = COUNT_W + 2;
  localparam int unsigned SEQUENCE_W = 16;

  typedef logic [SEQUENCE_W-1:0] sequence_t;

  nat_enqueue_if #(
      .NUM_QUEUES (NUM_QUEUES),
      .NUM_STREAMS(NUM_STREAMS)
  ) enqueue_bus ();

  nat_head_if #(
      .NUM_QUEUES (NUM_QUEUES),
      .NUM_STREAMS(NUM_STREAMS)
  ) head_bus ();

  nat_status_if #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_DESCRIPTORS(NUM_DESCRIPTORS)
  ) status_bus ();

  nat_power_if power_bus ();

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

  // Payload from the sequence number of the queue
  function automatic buffer_t payload_buffer(sequence_t number);
    return buffer_t'(number);
  endfunction

  function automatic length_t payload_length(sequence_t number);
    return length_t'(~number);
  endfunction

  function automatic logic [STREAM_W-1:0] payload_stream(sequence_t number);
    return STREAM_W'(number >> 3);
  endfunction

  function automatic timestamp_t payload_time(sequence_t number);
    return {number, ~number, number};
  endfunction

  function automatic epoch_t payload_epoch(sequence_t number);
    return epoch_t'(number ^ 16'h5A5A);
  endfunction

  sequence_t enqueued[NUM_QUEUES];
  sequence_t installed_count[NUM_QUEUES];

  // Drive the unit
  assign enqueue_bus.valid = enqueue_valid;
  assign enqueue_bus.queue = enqueue_queue;
  assign enqueue_bus.buffer = payload_buffer(enqueued[enqueue_queue]);
  assign enqueue_bus.length = payload_length(enqueued[enqueue_queue]);
  assign enqueue_bus.stream = payload_stream(enqueued[enqueue_queue]);
  assign enqueue_bus.eligibility_time = payload_time(enqueued[enqueue_queue]);
  assign enqueue_bus.eligibility_epoch = payload_epoch(enqueued[enqueue_queue]);
  assign head_bus.accept = accept;
  assign status_bus.occupancy_queue = occupancy_queue;
  assign power_bus.now = now;
  assign power_bus.now_epoch = now_epoch;
  assign power_bus.gate_force = 1'b1;

  // Reset in the first cycle only
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  // Credits held by the scheduler side, heads waiting for their accept
  logic [TOTAL_W-1:0] credits;
  logic [NUM_QUEUES-1:0] installed;
  logic [NUM_QUEUES-1:0] install_hit;

  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      install_hit[queue] = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (head_bus.install_valid[lane] && head_bus.install_queue[lane] == QUEUE_W'(queue)) begin
          install_hit[queue] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits   <= TOTAL_W'(NUM_DESCRIPTORS);
      installed <= '0;
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        enqueued[queue] <= '0;
        installed_count[queue] <= '0;
      end
    end else begin
      credits   <= credits - TOTAL_W'(enqueue_valid) + TOTAL_W'(enqueue_bus.credit_return);
      installed <= (installed & ~accept) | install_hit;
      if (enqueue_valid) enqueued[enqueue_queue] <= enqueued[enqueue_queue] + 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        if (head_bus.install_valid[lane]) begin
          installed_count[head_bus.install_queue[lane]] <=
              installed_count[head_bus.install_queue[lane]] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (initial_cycle)
      assume (!rst_n);
      else assume (rst_n);
    assume (!enqueue_valid || credits != '0);
    assume ({1'b0, enqueue_queue} < (QUEUE_W + 1)'(NUM_QUEUES));
    assume ((accept & ~installed) == '0);
  end

  // Indices in use, by the shadow bitmap
  logic [NUM_DESCRIPTORS-1:0] in_use;
  logic [TOTAL_W-1:0] used_total;
  logic [TOTAL_W-1:0] queued_total;
  logic [TOTAL_W-1:0] free_total;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_use <= '0;
    end else begin
      if (u_desc.serve_valid) in_use[u_desc.serve_head] <= 1'b0;
      if (u_desc.incoming_valid) in_use[u_desc.allocate_index] <= 1'b1;
    end
  end

  always_comb begin
    used_total   = '0;
    queued_total = '0;
    free_total   = '0;
    for (int index = 0; index < NUM_DESCRIPTORS; index++) begin
      used_total = used_total + TOTAL_W'(in_use[index]);
    end
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      queued_total = queued_total + TOTAL_W'(u_desc.queue_count[queue]);
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      free_total = free_total + TOTAL_W'(u_desc.free_count[bank]);
    end
  end

`ifdef NAT_FORMAL_CONSERVATION
  // Property 1: conservation of descriptors
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (queued_total + free_total == TOTAL_W'(NUM_DESCRIPTORS));
      assert (credits + queued_total + TOTAL_W'(u_desc.incoming_valid)
              == TOTAL_W'(NUM_DESCRIPTORS));
    end
  end
`endif

`ifdef NAT_FORMAL_UNIQUE
  // Property 1, by index: nothing handed out twice, nothing freed twice
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (used_total == queued_total);
      if (u_desc.incoming_valid) assert (!in_use[u_desc.allocate_index]);
      if (u_desc.serve_valid) assert (in_use[u_desc.serve_head]);
      if (u_desc.serve_valid && u_desc.incoming_valid) begin
        assert (u_desc.serve_head != u_desc.allocate_index);
      end
    end
  end

`endif

`ifdef NAT_FORMAL_ORDER
  // Property 2: each install is the next frame of its queue, into an empty head
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (head_bus.install_valid[0] && head_bus.install_valid[1]) begin
        assert (head_bus.install_queue[0] != head_bus.install_queue[1]);
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (head_bus.install_valid[lane]) begin
          assert (!installed[head_bus.install_queue[lane]]);
          assert (installed_count[head_bus.install_queue[lane]]
                  != enqueued[head_bus.install_queue[lane]]);
          assert (head_bus.install_buffer[lane] == payload_buffer(
              installed_count[head_bus.install_queue[lane]]
          ));
          assert (head_bus.install_length[lane] == payload_length(
              installed_count[head_bus.install_queue[lane]]
          ));
          assert (head_bus.install_stream[lane] == payload_stream(
              installed_count[head_bus.install_queue[lane]]
          ));
          assert (head_bus.install_time[lane] == payload_time(
              installed_count[head_bus.install_queue[lane]]
          ));
          assert (head_bus.install_epoch[lane] == payload_epoch(
              installed_count[head_bus.install_queue[lane]]
          ));
        end
      end
    end
  end
`endif

`ifdef NAT_FORMAL_COVER
  // An index freed and handed out again, and an index back from the list RAM
  logic freed_seen;
  logic [INDEX_W-1:0] freed_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freed_seen <= 1'b0;
    end else if (u_desc.serve_valid && !freed_seen) begin
      freed_seen  <= 1'b1;
      freed_index <= u_desc.serve_head;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_reuse : cover (freed_seen && u_desc.incoming_valid && u_desc.allocate_index == freed_index);
      c_spill_read : cover (u_desc.free_store_read != '0);
    end
  end
`endif

`ifdef NAT_FORMAL_COVER_FULL
  // Every descriptor in use, then one freed and handed out again. The pool is filled
  // before the first accept, which only narrows the search.
  logic all_seen;
  logic reuse_pending;
  logic [INDEX_W-1:0] reuse_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      all_seen <= 1'b0;
      reuse_pending <= 1'b0;
    end else begin
      if (used_total == TOTAL_W'(NUM_DESCRIPTORS)) all_seen <= 1'b1;
      if (all_seen && u_desc.serve_valid && !reuse_pending) begin
        reuse_pending <= 1'b1;
        reuse_index   <= u_desc.serve_head;
      end
    end
  end

  always_comb begin
    if (rst_n && !all_seen) begin
      assume (accept == '0);
      assume (enqueue_valid == (credits != '0));
    end
  end

  always_comb begin
    if (rst_n) begin
      c_all_in_use : cover (used_total == TOTAL_W'(NUM_DESCRIPTORS));
      c_bank_dry : cover (u_desc.incoming_valid && !u_desc.available[u_desc.wanted_bank]);
      c_reuse_after_full :
      cover (reuse_pending && u_desc.incoming_valid && u_desc.allocate_index == reuse_index);
    end
  end
`endif

endmodule
