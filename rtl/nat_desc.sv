// Descriptor manager: linked-list queues over a shared descriptor pool.
// Every enqueue takes an index from one of two bank free lists. A frame for an empty
// queue goes straight to the head registers of egress; otherwise it is written to the
// data RAM and linked behind the tail. Accepted heads wait in a pending mask and are
// served one per cycle: the head index is freed and the successor is fetched through
// the link RAM and the data RAM, then installed. Every RAM pin is driven from flops,
// so each access is decided one cycle before the macro sees it.
module nat_desc #(
    parameter int unsigned NUM_QUEUES = nat_pkg::NUM_PORTS * nat_pkg::QUEUES_PER_PORT,
    parameter int unsigned NUM_STREAMS = nat_pkg::NUM_STREAMS,
    parameter int unsigned NUM_DESCRIPTORS = nat_pkg::NUM_DESCRIPTORS
) (
    input logic clk,
    input logic rst_n,
    nat_enqueue_if.desc enqueue,
    nat_head_if.desc head,
    nat_status_if.desc status,
    nat_power_if.unit power
);

  localparam int unsigned QUEUE_W = nat_pkg::width_of(NUM_QUEUES);
  localparam int unsigned STREAM_W = nat_pkg::width_of(NUM_STREAMS);
  localparam int unsigned INDEX_W = $clog2(NUM_DESCRIPTORS);
  localparam int unsigned COUNT_W = $clog2(NUM_DESCRIPTORS + 1);
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned BANK_DEPTH = NUM_DESCRIPTORS / NUM_BANKS;
  localparam int unsigned BANK_ADDRESS_W = INDEX_W - 1;
  localparam int unsigned BANK_COUNT_W = $clog2(BANK_DEPTH + 1);
  localparam int unsigned LINKS_PER_WORD = 4;
  localparam int unsigned LINK_LANE_W = 2;
  localparam int unsigned LINK_DEPTH = NUM_DESCRIPTORS / LINKS_PER_WORD;
  localparam int unsigned FETCH_DEPTH = 4;
  localparam int unsigned FETCH_POINTER_W = 2;
  localparam int unsigned FETCH_COUNT_W = 3;
  localparam int unsigned INSTALL_LANES = 2;
  localparam int unsigned LANE_FETCH = 0;
  localparam int unsigned LANE_EMPTY = 1;

  // Index: bank in the top bit, link lane in the bottom bits
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [QUEUE_W-1:0] queue_t;

  typedef struct packed {
    nat_pkg::buffer_t buffer;
    nat_pkg::length_t length;
    logic [STREAM_W-1:0] stream;
    nat_pkg::timestamp_t eligibility_time;
    nat_pkg::epoch_t eligibility_epoch;
  } descriptor_t;

  localparam int unsigned DESCRIPTOR_W = $bits(descriptor_t);

  // Banks, link words and free-list words split the pool evenly
  if (NUM_DESCRIPTORS < 8 || (1 << INDEX_W) != NUM_DESCRIPTORS) begin : g_size_check
    $error("NUM_DESCRIPTORS must be a power of two, at least 8");
  end

  // Incoming enqueue, registered

  logic incoming_valid;
  queue_t incoming_queue;
  descriptor_t incoming_descriptor;
  logic incoming_clk;

  nat_clock_gate #(
      .FLOPS(QUEUE_W + DESCRIPTOR_W)
  ) u_incoming_gate (
      .clk(clk),
      .enable(enqueue.valid),
      .force_on(power.gate_force),
      .gated_clk(incoming_clk)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) incoming_valid <= 1'b0;
    else incoming_valid <= enqueue.valid;
  end

  always_ff @(posedge incoming_clk) begin
    if (enqueue.valid) begin
      incoming_queue <= enqueue.queue;
      incoming_descriptor.buffer <= enqueue.buffer;
      incoming_descriptor.length <= enqueue.length;
      incoming_descriptor.stream <= enqueue.stream;
      incoming_descriptor.eligibility_time <= enqueue.eligibility_time;
      incoming_descriptor.eligibility_epoch <= enqueue.eligibility_epoch;
    end
  end

  // Queue state

  index_t queue_head[NUM_QUEUES];
  index_t queue_tail[NUM_QUEUES];
  count_t queue_count[NUM_QUEUES];

  // Serve stage (one dequeue, registered from the arbiter)
  logic serve_valid;
  logic [NUM_QUEUES-1:0] serve_grant;
  queue_t serve_queue;
  index_t serve_head;
  count_t serve_count;
  logic serve_same_queue;
  logic serve_fetch;

  // Enqueue stage
  count_t enqueue_count;
  index_t enqueue_tail;
  logic enqueue_into_empty;
  logic enqueue_append;
  count_t enqueue_count_next;
  logic allocate_bank;
  index_t allocate_index;

  // Fetch queue head
  logic fetch_waiting;
  logic fetch_pop;
  queue_t fetch_head_queue;
  index_t fetch_head_index;
  logic read_bank;
  logic read_hold;

  assign enqueue_count = queue_count[incoming_queue];
  assign enqueue_tail  = queue_tail[incoming_queue];

  // The grant is held one-hot, so head and count come from and-or muxes and the
  // index is encoded beside them.
  always_comb begin
    serve_queue = '0;
    serve_head  = '0;
    serve_count = '0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      serve_queue = serve_queue | (serve_grant[queue] ? queue_t'(queue) : '0);
      serve_head  = serve_head | (serve_grant[queue] ? queue_head[queue] : '0);
      serve_count = serve_count | (serve_grant[queue] ? queue_count[queue] : '0);
    end
  end

  // Same queue in one cycle: the dequeue goes first, so an enqueue behind a lone
  // accepted head finds the queue empty and is installed directly.
  assign serve_same_queue = serve_valid && incoming_valid && (serve_queue == incoming_queue);
  assign serve_fetch = serve_valid && (serve_count > count_t'(1));
  assign enqueue_into_empty = incoming_valid &&
      ((enqueue_count == '0) || (serve_same_queue && (enqueue_count == count_t'(1))));
  assign enqueue_append = incoming_valid && !enqueue_into_empty;
  assign enqueue_count_next = enqueue_count + 1'b1 - count_t'(serve_same_queue);

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue
    logic enqueue_hit;
    logic serve_hit;
    logic fetch_hit;
    logic load;
    logic state_clk;

    assign enqueue_hit = incoming_valid && (incoming_queue == queue_t'(queue));
    assign serve_hit = serve_grant[queue];
    assign fetch_hit = fetch_pop && (fetch_head_queue == queue_t'(queue));
    assign load = enqueue_hit || serve_hit || fetch_hit || !rst_n;

    nat_clock_gate #(
        .FLOPS(2 * INDEX_W + COUNT_W)
    ) u_state_gate (
        .clk(clk),
        .enable(load),
        .force_on(power.gate_force),
        .gated_clk(state_clk)
    );

    count_t count;
    index_t tail;
    index_t head_index;

    always_ff @(posedge state_clk) begin
      if (!rst_n) count <= '0;
      else if (enqueue_hit) count <= enqueue_count_next;
      else if (serve_hit) count <= serve_count - 1'b1;
    end

    always_ff @(posedge state_clk) begin
      if (enqueue_hit) tail <= allocate_index;
    end

    always_ff @(posedge state_clk) begin
      if (enqueue_hit && enqueue_into_empty) head_index <= allocate_index;
      else if (fetch_hit) head_index <= fetch_head_index;
    end

    assign queue_count[queue] = count;
    assign queue_tail[queue]  = tail;
    assign queue_head[queue]  = head_index;
  end

  // Occupancy counts every frame the queue holds, its head included, and keeps
  // counting an accepted head until its dequeue is served.
  if (NUM_QUEUES == (1 << QUEUE_W)) begin : g_occupancy_full
    assign status.occupancy_count = queue_count[status.occupancy_queue];
  end else begin : g_occupancy_partial
    assign status.occupancy_count = (status.occupancy_queue < queue_t'(NUM_QUEUES)) ?
        queue_count[status.occupancy_queue] : '0;
  end

  // Pending dequeues

  logic [NUM_QUEUES-1:0] pending;
  logic [NUM_QUEUES-1:0] pending_flags;
  logic [NUM_QUEUES-1:0] grant;
  logic grant_valid;
  logic pending_load;
  logic pending_clk;
  logic grant_load;
  logic grant_clk;
  logic serve_room;
  logic link_valid;
  logic [FETCH_COUNT_W-1:0] fetch_count;

  // A served flag is cleared a cycle after its grant and masked until then, so the
  // flag register is loaded from flops only.
  assign pending = pending_flags & ~serve_grant;

  // Pick only while the fetch queue has a place for every dequeue in flight, so the
  // serve stage never stalls.
  assign serve_room = ({1'b0, fetch_count} + (FETCH_COUNT_W + 1)'(link_valid) +
                       (FETCH_COUNT_W + 1)'(serve_valid)) < (FETCH_COUNT_W + 1)'(FETCH_DEPTH);

  nat_desc_arbiter #(
      .REQUESTS(NUM_QUEUES)
  ) u_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .gate_force(power.gate_force),
      .request(pending),
      .enable(serve_room),
      .grant_valid(grant_valid),
      .grant(grant)
  );

  assign pending_load = serve_valid || (head.accept != '0) || !rst_n;

  nat_clock_gate #(
      .FLOPS(NUM_QUEUES)
  ) u_pending_gate (
      .clk(clk),
      .enable(pending_load),
      .force_on(power.gate_force),
      .gated_clk(pending_clk)
  );

  always_ff @(posedge pending_clk) begin
    if (!rst_n) pending_flags <= '0;
    else if (pending_load) pending_flags <= pending | head.accept;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) serve_valid <= 1'b0;
    else serve_valid <= grant_valid;
  end

  assign grant_load = grant_valid || serve_valid || !rst_n;

  nat_clock_gate #(
      .FLOPS(NUM_QUEUES)
  ) u_grant_gate (
      .clk(clk),
      .enable(grant_load),
      .force_on(power.gate_force),
      .gated_clk(grant_clk)
  );

  always_ff @(posedge grant_clk) begin
    if (!rst_n) serve_grant <= '0;
    else if (grant_load) serve_grant <= grant;
  end

  assign enqueue.credit_return = serve_valid && rst_n;

  // Freed index, registered on its way to the free list. The credit goes back in
  // the serve cycle, and the index is in the list by the time a credited enqueue
  // can arrive, two cycles later.
  logic   release_valid;
  index_t release_index;

  always_ff @(posedge clk) begin
    if (!rst_n) release_valid <= 1'b0;
    else release_valid <= serve_valid;
  end

  always_ff @(posedge clk) begin
    if (serve_valid) release_index <= serve_head;
  end

  // Free lists and bank steering

  logic [NUM_BANKS-1:0] available;
  logic [NUM_BANKS-1:0][BANK_ADDRESS_W-1:0] allocate_address;
  logic [NUM_BANKS-1:0][BANK_COUNT_W-1:0] free_count;
  logic [NUM_BANKS-1:0][BANK_COUNT_W-1:0] list_free_count;
  // Free-list levels below are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_BANKS-1:0][BANK_COUNT_W-1:0] free_fresh_used;
  logic [NUM_BANKS-1:0][1:0] free_buffered;
  logic [NUM_BANKS-1:0] free_read_in_flight;
  logic [NUM_BANKS-1:0][BANK_COUNT_W-1:0] free_stored;
  logic [NUM_BANKS-1:0] free_store_push;
  logic [NUM_BANKS-1:0] free_store_read;
  /* verilator lint_on UNUSEDSIGNAL */
  logic preferred_bank;
  logic wanted_bank;

  // An enqueue takes the bank the data read leaves alone. When that bank is empty it
  // takes the other one, and a data write there makes the read wait a cycle.
  assign wanted_bank = fetch_waiting ? !read_bank : preferred_bank;
  assign allocate_bank = available[wanted_bank] ? wanted_bank : !wanted_bank;
  assign allocate_index = {allocate_bank, allocate_address[allocate_bank]};
  assign read_hold = fetch_waiting && enqueue_append && (allocate_bank == read_bank);
  assign fetch_pop = fetch_waiting && !read_hold;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_free
    nat_desc_free #(
        .DEPTH(BANK_DEPTH)
    ) u_free (
        .clk(clk),
        .rst_n(rst_n),
        .gate_force(power.gate_force),
        .allocate(incoming_valid && (allocate_bank == 1'(bank))),
        .allocate_address(allocate_address[bank]),
        .available(available[bank]),
        .release_valid(release_valid && (release_index[INDEX_W-1] == 1'(bank))),
        .release_address(release_index[BANK_ADDRESS_W-1:0]),
        .free_count(list_free_count[bank]),
        .fresh_used(free_fresh_used[bank]),
        .buffered(free_buffered[bank]),
        .read_in_flight(free_read_in_flight[bank]),
        .stored(free_stored[bank]),
        .store_push(free_store_push[bank]),
        .store_read(free_store_read[bank])
    );

    // The registered release counts as free
    assign free_count[bank] = list_free_count[bank] +
        BANK_COUNT_W'(release_valid && (release_index[INDEX_W-1] == 1'(bank)));
  end

  // Balance the banks while no data read steers the choice
  always_ff @(posedge clk) begin
    if (!rst_n) preferred_bank <= 1'b0;
    else preferred_bank <= free_count[1] > free_count[0];
  end

  // Link RAM, four links a word

  logic [LINKS_PER_WORD*INDEX_W-1:0] link_read_data;
  logic [LINK_LANE_W-1:0] link_lane;
  queue_t link_queue;
  index_t link_next;
  logic link_write_valid;
  index_t link_write_tail;
  index_t link_write_next;
  logic link_bypass;
  index_t link_bypass_next;

  // The link write reaches the RAM a cycle after its enqueue
  always_ff @(posedge clk) begin
    if (!rst_n) link_write_valid <= 1'b0;
    else link_write_valid <= enqueue_append;
  end

  always_ff @(posedge clk) begin
    if (enqueue_append) begin
      link_write_tail <= enqueue_tail;
      link_write_next <= allocate_index;
    end
  end

  nat_ram_1r1w #(
      .DEPTH(LINK_DEPTH),
      .WIDTH(LINKS_PER_WORD * INDEX_W),
      .LANES(LINKS_PER_WORD)
  ) u_link (
      .clk(clk),
      .read_enable(serve_fetch),
      .read_address(serve_head[INDEX_W-1:LINK_LANE_W]),
      .read_data(link_read_data),
      .write_enable(link_write_valid),
      .write_address(link_write_tail[INDEX_W-1:LINK_LANE_W]),
      .write_lanes(LINKS_PER_WORD'(1) << link_write_tail[LINK_LANE_W-1:0]),
      .write_data({LINKS_PER_WORD{link_write_next}})
  );

  always_ff @(posedge clk) begin
    if (!rst_n) link_valid <= 1'b0;
    else link_valid <= serve_fetch;
  end

  // A dequeue right behind an append to a one-frame queue reads the link that is
  // being written in the same cycle, and the RAM returns the old word then. The
  // written value is forwarded instead.
  always_ff @(posedge clk) begin
    if (serve_fetch) begin
      link_queue <= serve_queue;
      link_lane <= serve_head[LINK_LANE_W-1:0];
      link_bypass <= link_write_valid && (link_write_tail == serve_head);
      link_bypass_next <= link_write_next;
    end
  end

  assign link_next = link_bypass ? link_bypass_next : link_read_data[link_lane*INDEX_W+:INDEX_W];

  // Fetch queue between the link read and the data read

  queue_t fetch_queue[FETCH_DEPTH];
  index_t fetch_index[FETCH_DEPTH];
  logic [FETCH_POINTER_W-1:0] fetch_write_pointer;
  logic [FETCH_POINTER_W-1:0] fetch_read_pointer;

  for (genvar entry = 0; entry < FETCH_DEPTH; entry++) begin : g_fetch
    logic load;
    logic entry_clk;

    assign load = link_valid && (fetch_write_pointer == FETCH_POINTER_W'(entry));

    nat_clock_gate #(
        .FLOPS(QUEUE_W + INDEX_W)
    ) u_entry_gate (
        .clk(clk),
        .enable(load),
        .force_on(power.gate_force),
        .gated_clk(entry_clk)
    );

    queue_t entry_queue;
    index_t entry_index;

    always_ff @(posedge entry_clk) begin
      if (load) begin
        entry_queue <= link_queue;
        entry_index <= link_next;
      end
    end

    assign fetch_queue[entry] = entry_queue;
    assign fetch_index[entry] = entry_index;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_write_pointer <= '0;
      fetch_read_pointer <= '0;
      fetch_count <= '0;
    end else begin
      if (link_valid) fetch_write_pointer <= fetch_write_pointer + 1'b1;
      if (fetch_pop) fetch_read_pointer <= fetch_read_pointer + 1'b1;
      fetch_count <= fetch_count + FETCH_COUNT_W'(link_valid) - FETCH_COUNT_W'(fetch_pop);
    end
  end

  assign fetch_waiting = fetch_count != '0;
  assign fetch_head_queue = fetch_queue[fetch_read_pointer];
  assign fetch_head_index = fetch_index[fetch_read_pointer];
  assign read_bank = fetch_head_index[INDEX_W-1];

  // Data RAM banks, accessed a cycle after the decision

  logic [NUM_BANKS-1:0][DESCRIPTOR_W-1:0] bank_read_data;
  logic [NUM_BANKS-1:0] bank_write;
  logic [NUM_BANKS-1:0] bank_read;
  logic [NUM_BANKS-1:0] access_select;
  logic [NUM_BANKS-1:0] access_write;
  logic [NUM_BANKS-1:0][BANK_ADDRESS_W-1:0] access_address;
  descriptor_t access_write_data;
  logic access_load;
  logic access_clk;
  logic access_valid;
  logic access_bank;
  queue_t access_queue;
  logic data_valid;
  logic data_bank;
  queue_t data_queue;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_data
    assign bank_write[bank] = enqueue_append && (allocate_bank == 1'(bank));
    assign bank_read[bank]  = fetch_pop && (read_bank == 1'(bank));

    nat_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(DESCRIPTOR_W)
    ) u_data (
        .clk(clk),
        .select(access_select[bank]),
        .write(access_write[bank]),
        .address(access_address[bank]),
        .write_data(access_write_data),
        .read_data(bank_read_data[bank])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_select <= '0;
      access_write  <= '0;
    end else begin
      access_select <= bank_write | bank_read;
      access_write  <= bank_write;
    end
  end

  assign access_load = enqueue_append || fetch_pop;

  nat_clock_gate #(
      .FLOPS(NUM_BANKS * BANK_ADDRESS_W + DESCRIPTOR_W)
  ) u_access_gate (
      .clk(clk),
      .enable(access_load),
      .force_on(power.gate_force),
      .gated_clk(access_clk)
  );

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_access
    always_ff @(posedge access_clk) begin
      if (bank_write[bank]) access_address[bank] <= allocate_index[BANK_ADDRESS_W-1:0];
      else if (bank_read[bank]) access_address[bank] <= fetch_head_index[BANK_ADDRESS_W-1:0];
    end
  end

  always_ff @(posedge access_clk) begin
    if (enqueue_append) access_write_data <= incoming_descriptor;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_valid <= 1'b0;
      data_valid   <= 1'b0;
    end else begin
      access_valid <= fetch_pop;
      data_valid   <= access_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_pop) begin
      access_queue <= fetch_head_queue;
      access_bank  <= read_bank;
    end
    if (access_valid) begin
      data_queue <= access_queue;
      data_bank  <= access_bank;
    end
  end

  // Install lanes, registered

  logic [INSTALL_LANES-1:0] install_valid;
  logic [INSTALL_LANES-1:0] install_load;
  queue_t [INSTALL_LANES-1:0] install_queue;
  descriptor_t [INSTALL_LANES-1:0] install_descriptor;
  descriptor_t [INSTALL_LANES-1:0] install_next;
  queue_t [INSTALL_LANES-1:0] install_queue_next;

  assign install_load[LANE_FETCH] = data_valid;
  assign install_next[LANE_FETCH] = bank_read_data[data_bank];
  assign install_queue_next[LANE_FETCH] = data_queue;
  assign install_load[LANE_EMPTY] = enqueue_into_empty;
  assign install_next[LANE_EMPTY] = incoming_descriptor;
  assign install_queue_next[LANE_EMPTY] = incoming_queue;

  always_ff @(posedge clk) begin
    if (!rst_n) install_valid <= '0;
    else install_valid <= install_load;
  end

  for (genvar lane = 0; lane < INSTALL_LANES; lane++) begin : g_install
    logic lane_clk;

    nat_clock_gate #(
        .FLOPS(QUEUE_W + DESCRIPTOR_W)
    ) u_lane_gate (
        .clk(clk),
        .enable(install_load[lane]),
        .force_on(power.gate_force),
        .gated_clk(lane_clk)
    );

    queue_t lane_queue;
    descriptor_t lane_descriptor;

    always_ff @(posedge lane_clk) begin
      if (install_load[lane]) begin
        lane_queue <= install_queue_next[lane];
        lane_descriptor <= install_next[lane];
      end
    end

    assign install_queue[lane] = lane_queue;
    assign install_descriptor[lane] = lane_descriptor;

    assign head.install_valid[lane] = install_valid[lane] && rst_n;
    assign head.install_queue[lane] = install_queue[lane];
    assign head.install_buffer[lane] = install_descriptor[lane].buffer;
    assign head.install_length[lane] = install_descriptor[lane].length;
    assign head.install_stream[lane] = install_descriptor[lane].stream;
    assign head.install_time[lane] = install_descriptor[lane].eligibility_time;
    assign head.install_epoch[lane] = install_descriptor[lane].eligibility_epoch;
  end

endmodule
