// Assertions of the descriptor manager
module nat_desc_checker #(
    parameter int unsigned NUM_QUEUES = 128,
    parameter int unsigned NUM_STREAMS = 1024,
    parameter int unsigned NUM_DESCRIPTORS = 4096,
    // Shadow lists and the index bitmap run up to this pool size
    parameter int unsigned TRACK_LIMIT = 4096,
    localparam int unsigned QUEUE_W = nat_pkg::width_of(NUM_QUEUES),
    localparam int unsigned STREAM_W = nat_pkg::width_of(NUM_STREAMS),
    localparam int unsigned INDEX_W = $clog2(NUM_DESCRIPTORS),
    localparam int unsigned COUNT_W = $clog2(NUM_DESCRIPTORS + 1),
    localparam int unsigned NUM_BANKS = 2,
    localparam int unsigned BANK_DEPTH = NUM_DESCRIPTORS / NUM_BANKS,
    localparam int unsigned BANK_COUNT_W = $clog2(BANK_DEPTH + 1),
    localparam int unsigned LANES = 2
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                                               enqueue_valid,
    input nat_pkg::buffer_t                                   enqueue_buffer,
    input nat_pkg::length_t                                   enqueue_length,
    input logic                [  STREAM_W-1:0]               enqueue_stream,
    input nat_pkg::timestamp_t                                enqueue_time,
    input nat_pkg::epoch_t                                    enqueue_epoch,
    input logic                                               credit_return,
    input logic                [     LANES-1:0]               install_valid,
    input logic                [     LANES-1:0][ QUEUE_W-1:0] install_queue,
    input nat_pkg::buffer_t    [     LANES-1:0]               install_buffer,
    input nat_pkg::length_t    [     LANES-1:0]               install_length,
    input logic                [     LANES-1:0][STREAM_W-1:0] install_stream,
    input nat_pkg::timestamp_t [     LANES-1:0]               install_time,
    input nat_pkg::epoch_t     [     LANES-1:0]               install_epoch,
    input logic                [NUM_QUEUES-1:0]               accept,

    // Enqueue and serve stages
    input logic               incoming_valid,
    input logic [QUEUE_W-1:0] incoming_queue,
    input logic [INDEX_W-1:0] allocate_index,
    input logic               allocate_bank,
    input logic               serve_valid,
    input logic [QUEUE_W-1:0] serve_queue,
    input logic [INDEX_W-1:0] serve_head,
    input logic               release_valid,

    // Queue state and pending mask
    input logic [   COUNT_W-1:0] queue_count[NUM_QUEUES],
    input logic [   INDEX_W-1:0] queue_head [NUM_QUEUES],
    input logic [   INDEX_W-1:0] queue_tail [NUM_QUEUES],
    input logic [NUM_QUEUES-1:0] pending,

    // Free lists
    input logic [NUM_BANKS-1:0][BANK_COUNT_W-1:0] free_count,
    input logic [NUM_BANKS-1:0]                   available,
    input logic [NUM_BANKS-1:0][BANK_COUNT_W-1:0] free_fresh_used,
    input logic [NUM_BANKS-1:0][             1:0] free_buffered,
    input logic [NUM_BANKS-1:0]                   free_read_in_flight,
    input logic [NUM_BANKS-1:0][BANK_COUNT_W-1:0] free_stored,
    input logic [NUM_BANKS-1:0]                   free_store_push,
    input logic [NUM_BANKS-1:0]                   free_store_read,

    // Data banks and fetch queue
    input logic [NUM_BANKS-1:0] bank_write,
    input logic [NUM_BANKS-1:0] bank_read,
    input logic [          2:0] fetch_count
);

  localparam bit TRACK = NUM_DESCRIPTORS <= TRACK_LIMIT;
  localparam int unsigned FETCH_DEPTH = 4;
  localparam int unsigned BUFFER_DEPTH = 3;
  localparam int unsigned TOTAL_W = COUNT_W + 8;

  // Descriptor conservation. A queue count includes its accepted head until the
  // dequeue is served, so the accepted-pending descriptors need no term of their own.
  // The free count of a bank includes the index in the release register.
  logic [TOTAL_W-1:0] queued_total;
  logic [TOTAL_W-1:0] free_total;
  logic [TOTAL_W-1:0] free_parts;

  always_comb begin
    queued_total = '0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      queued_total = queued_total + TOTAL_W'(queue_count[queue]);
    end
    free_total = '0;
    free_parts = TOTAL_W'(release_valid);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      free_total = free_total + TOTAL_W'(free_count[bank]);
      free_parts = free_parts + TOTAL_W'(BANK_DEPTH) - TOTAL_W'(free_fresh_used[bank]) +
          TOTAL_W'(free_buffered[bank]) + TOTAL_W'(free_read_in_flight[bank]) +
          TOTAL_W'(free_stored[bank]);
    end
  end

  a_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      queued_total + free_total == TOTAL_W'(NUM_DESCRIPTORS));

  a_free_count_parts :
  assert property (@(posedge clk) disable iff (!rst_n) free_total == free_parts);

  // Credits: every enqueue holds one, every credit return gives one back
  logic [TOTAL_W-1:0] credits_out;

  always_ff @(posedge clk) begin
    if (!rst_n) credits_out <= '0;
    else credits_out <= credits_out + TOTAL_W'(enqueue_valid) - TOTAL_W'(credit_return);
  end

  a_enqueue_credited :
  assert property (@(posedge clk) disable iff (!rst_n) credits_out <= TOTAL_W'(NUM_DESCRIPTORS));

  a_credits_match_queues :
  assert property (@(posedge clk) disable iff (!rst_n)
      credits_out == queued_total + TOTAL_W'(incoming_valid));

  // Free list FIFOs
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    a_store_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_store_push[bank] && !free_store_read[bank] |->
        free_stored[bank] < BANK_COUNT_W'(BANK_DEPTH));

    a_store_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_store_read[bank] |-> free_stored[bank] != '0);

    a_buffer_bound :
    assert property (@(posedge clk) disable iff (!rst_n) free_buffered[bank] <= 2'(BUFFER_DEPTH));

    a_fresh_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_fresh_used[bank] <= BANK_COUNT_W'(BANK_DEPTH));

    // A stored index is always backed by one in the buffer, so a bank with any free
    // index can hand one out at once
    a_buffer_refilled :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_stored[bank] != '0 || free_read_in_flight[bank] |-> free_buffered[bank] != '0);

    a_allocate_available :
    assert property (@(posedge clk) disable iff (!rst_n)
        incoming_valid && allocate_bank == 1'(bank) |-> available[bank]);

    a_bank_single_port :
    assert property (@(posedge clk) disable iff (!rst_n) !(bank_write[bank] && bank_read[bank]));
  end

  // Enqueues come only with a credit, so some bank always has an index
  a_enqueue_has_index :
  assert property (@(posedge clk) disable iff (!rst_n) incoming_valid |-> available != '0);

  a_enqueue_queue_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      incoming_valid |-> {1'b0, incoming_queue} < (QUEUE_W + 1)'(NUM_QUEUES));

  a_fetch_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_count <= 3'(FETCH_DEPTH));

  a_serve_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
      serve_valid |-> queue_count[serve_queue] != '0);

  // Install lanes and accepts
  logic [NUM_QUEUES-1:0] installed;

  a_lanes_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_valid[0] && install_valid[1] |-> install_queue[0] != install_queue[1]);

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue
    logic install_hit;
    logic allocate_clash;

    assign install_hit = (install_valid[0] && install_queue[0] == QUEUE_W'(queue)) ||
        (install_valid[1] && install_queue[1] == QUEUE_W'(queue));

    // Cheap uniqueness check at every size: a new index is no live tail and no head
    // that is installed or waiting for its dequeue. The head register of a queue is
    // stale while its successor is being fetched, so it is left out then.
    assign allocate_clash = queue_count[queue] != '0 && (allocate_index == queue_tail[queue] ||
        (allocate_index == queue_head[queue] && (installed[queue] || pending[queue] ||
        (serve_valid && serve_queue == QUEUE_W'(queue)))));

    always_ff @(posedge clk) begin
      if (!rst_n) installed[queue] <= 1'b0;
      else if (install_hit) installed[queue] <= 1'b1;
      else if (accept[queue]) installed[queue] <= 1'b0;
    end

    a_accept_installed :
    assert property (@(posedge clk) disable iff (!rst_n) accept[queue] |-> installed[queue]);

    a_accept_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        accept[queue] |-> !pending[queue] && !(serve_valid && serve_queue == QUEUE_W'(queue)));

    a_install_free_slot :
    assert property (@(posedge clk) disable iff (!rst_n) install_hit |-> !installed[queue]);

    a_pending_nonempty :
    assert property (@(posedge clk) disable iff (!rst_n)
        pending[queue] |-> queue_count[queue] != '0);

    a_allocate_unique :
    assert property (@(posedge clk) disable iff (!rst_n) incoming_valid |-> !allocate_clash);
  end

  // Shadow lists: FIFO order of freed indices and of installed descriptors
  if (TRACK) begin : g_track
    typedef struct packed {
      nat_pkg::buffer_t buffer;
      nat_pkg::length_t length;
      logic [STREAM_W-1:0] stream;
      nat_pkg::timestamp_t eligibility_time;
      nat_pkg::epoch_t eligibility_epoch;
    } descriptor_t;

    logic [NUM_DESCRIPTORS-1:0] in_use;
    logic [COUNT_W-1:0] used_count;
    logic [INDEX_W-1:0] shadow_next[NUM_DESCRIPTORS];
    descriptor_t shadow_descriptor[NUM_DESCRIPTORS];
    logic [INDEX_W-1:0] shadow_head[NUM_QUEUES];
    logic [INDEX_W-1:0] shadow_tail[NUM_QUEUES];
    logic [COUNT_W-1:0] shadow_count[NUM_QUEUES];
    logic [NUM_QUEUES-1:0] expect_valid;
    descriptor_t expect_descriptor[NUM_QUEUES];
    descriptor_t incoming_descriptor;
    descriptor_t [LANES-1:0] install_descriptor;
    logic used_set;
    logic used_clear;

    always_ff @(posedge clk) begin
      if (enqueue_valid) begin
        incoming_descriptor <= '{
            enqueue_buffer,
            enqueue_length,
            enqueue_stream,
            enqueue_time,
            enqueue_epoch
        };
      end
    end

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign install_descriptor[lane] = '{
              install_buffer[lane],
              install_length[lane],
              install_stream[lane],
              install_time[lane],
              install_epoch[lane]
          };
    end

    // The bitmap count follows every bit that changes, so it is the population count
    assign used_set = incoming_valid && !in_use[allocate_index];
    assign used_clear = serve_valid && in_use[serve_head] &&
        !(incoming_valid && allocate_index == serve_head);

    always_ff @(posedge clk) begin
      logic [COUNT_W-1:0] serve_before;
      logic [COUNT_W-1:0] enqueue_before;
      logic [INDEX_W-1:0] successor;

      if (!rst_n) begin
        in_use <= '0;
        used_count <= '0;
        expect_valid <= '0;
        for (int queue = 0; queue < NUM_QUEUES; queue++) shadow_count[queue] <= '0;
      end else begin
        used_count <= used_count + COUNT_W'(used_set) - COUNT_W'(used_clear);
        for (int lane = 0; lane < LANES; lane++) begin
          if (install_valid[lane]) expect_valid[install_queue[lane]] <= 1'b0;
        end

        // Dequeue before enqueue, as in the design
        serve_before = shadow_count[serve_queue];
        if (serve_valid) begin
          successor = shadow_next[serve_head];
          in_use[serve_head] <= 1'b0;
          shadow_count[serve_queue] <= serve_before - 1'b1;
          if (serve_before > COUNT_W'(1)) begin
            shadow_head[serve_queue] <= successor;
            expect_valid[serve_queue] <= 1'b1;
            expect_descriptor[serve_queue] <= shadow_descriptor[successor];
          end
        end

        if (incoming_valid) begin
          enqueue_before = shadow_count[incoming_queue];
          if (serve_valid && serve_queue == incoming_queue) enqueue_before = serve_before - 1'b1;
          in_use[allocate_index] <= 1'b1;
          shadow_descriptor[allocate_index] <= incoming_descriptor;
          shadow_count[incoming_queue] <= enqueue_before + 1'b1;
          shadow_tail[incoming_queue] <= allocate_index;
          if (enqueue_before == '0) begin
            shadow_head[incoming_queue] <= allocate_index;
            expect_valid[incoming_queue] <= 1'b1;
            expect_descriptor[incoming_queue] <= incoming_descriptor;
          end else begin
            shadow_next[shadow_tail[incoming_queue]] <= allocate_index;
          end
        end
      end
    end

    // Property 1 by index: nothing handed out twice, nothing freed twice
    a_allocate_unused :
    assert property (@(posedge clk) disable iff (!rst_n)
        incoming_valid |-> !in_use[allocate_index]);

    a_serve_used :
    assert property (@(posedge clk) disable iff (!rst_n) serve_valid |-> in_use[serve_head]);

    a_serve_allocate_distinct :
    assert property (@(posedge clk) disable iff (!rst_n)
        serve_valid && incoming_valid |-> serve_head != allocate_index);

    a_used_count :
    assert property (@(posedge clk) disable iff (!rst_n) TOTAL_W'(used_count) == queued_total);

    a_serve_shadow_head :
    assert property (@(posedge clk) disable iff (!rst_n)
        serve_valid |-> shadow_count[serve_queue] != '0 && serve_head == shadow_head[serve_queue]);

    // Property 2: each install is the next frame of its queue, every field of it
    for (genvar lane = 0; lane < LANES; lane++) begin : g_install
      a_install_due :
      assert property (@(posedge clk) disable iff (!rst_n)
          install_valid[lane] |-> expect_valid[install_queue[lane]]);

      a_install_descriptor :
      assert property (@(posedge clk) disable iff (!rst_n)
          install_valid[lane] |-> install_descriptor[lane] == expect_descriptor[install_queue[lane]]);
    end

    for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_count
      a_count_matches :
      assert property (@(posedge clk) disable iff (!rst_n)
          queue_count[queue] == shadow_count[queue]);
    end
  end

endmodule

bind nat_desc nat_desc_checker #(
    .NUM_QUEUES(NUM_QUEUES),
    .NUM_STREAMS(NUM_STREAMS),
    .NUM_DESCRIPTORS(NUM_DESCRIPTORS)
) u_nat_desc_checker (
    .clk(clk),
    .rst_n(rst_n),
    .enqueue_valid(enqueue.valid),
    .enqueue_buffer(enqueue.buffer),
    .enqueue_length(enqueue.length),
    .enqueue_stream(enqueue.stream),
    .enqueue_time(enqueue.eligibility_time),
    .enqueue_epoch(enqueue.eligibility_epoch),
    .credit_return(enqueue.credit_return),
    .install_valid(head.install_valid),
    .install_queue(head.install_queue),
    .install_buffer(head.install_buffer),
    .install_length(head.install_length),
    .install_stream(head.install_stream),
    .install_time(head.install_time),
    .install_epoch(head.install_epoch),
    .accept(head.accept),
    .incoming_valid(incoming_valid),
    .incoming_queue(incoming_queue),
    .allocate_index(allocate_index),
    .allocate_bank(allocate_bank),
    .serve_valid(serve_valid),
    .serve_queue(serve_queue),
    .serve_head(serve_head),
    .release_valid(release_valid),
    .queue_count(queue_count),
    .queue_head(queue_head),
    .queue_tail(queue_tail),
    .pending(pending),
    .free_count(free_count),
    .available(available),
    .free_fresh_used(free_fresh_used),
    .free_buffered(free_buffered),
    .free_read_in_flight(free_read_in_flight),
    .free_stored(free_stored),
    .free_store_push(free_store_push),
    .free_store_read(free_store_read),
    .bank_write(bank_write),
    .bank_read(bank_read),
    .fetch_count(fetch_count)
);
