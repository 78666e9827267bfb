// Top-level testbench of Nantahala-ATS
`timescale 1ps / 1ps

module nat_tb;
  import nat_pkg::*;
  import nat_tb_common_pkg::*;
  import nat_tb_pkg::*;
  import nat_model_pkg::*;

  localparam int unsigned NUM_QUEUES = NUM_PORTS * QUEUES_PER_PORT;
  localparam int unsigned NUM_OFFERS = NUM_PORTS * NUM_CLASSES;
  localparam int unsigned PORT_W = width_of(NUM_PORTS);
  localparam int unsigned STREAM_W = width_of(NUM_STREAMS);
  localparam int unsigned QUEUE_W = width_of(NUM_QUEUES);
  localparam int unsigned HEAD_LANES = 2;
  localparam int unsigned FAST_PORTS = 2;

  // Firmware calls, each returning its APB operations one at a time
  import "DPI-C" pure function longint nat_fw_sched_set(
    int  stream,
    real ns_per_bit,
    int  cbs_bits,
    int  group,
    int  enable,
    int  index
  );
  import "DPI-C" pure function longint nat_fw_group_set(
    int group,
    int max_residence_ns,
    int index
  );
  import "DPI-C" pure function longint nat_fw_qmap(
    int egress,
    int ingress,
    int cls,
    int queue_index,
    int index
  );
  import "DPI-C" pure function longint nat_fw_qmap_clear(
    int egress,
    int ingress,
    int cls,
    int index
  );
  import "DPI-C" pure function longint nat_fw_stream_op(
    int stream,
    int op,
    int index
  );
  import "DPI-C" pure function longint nat_fw_stream_read(
    int stream,
    int index
  );
  import "DPI-C" pure function longint nat_fw_sweep_interval(
    int cycles,
    int index
  );
  import "DPI-C" pure function longint nat_fw_ns_per_bit(real ns_per_bit);

  // Clock, reset and local time
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned now_ext = 0;
  longint unsigned previous_now = 0;
  bit time_frozen = 1'b0;
  longint unsigned time_boost = 0;
  timestamp_t local_time;

  logic [63:0] line_step;

  always #HALF_PERIOD clk = ~clk;

  // Ports and local time move together, but the lines keep running while time stands still
  assign line_step = (!time_frozen && TIME_STEP + time_boost > TIME_STEP) ? TIME_STEP + time_boost :
      TIME_STEP;

  always @(posedge clk) begin
    cycle   <= cycle + 1;
    now_ext <= now_ext + (time_frozen ? 64'd0 : TIME_STEP) + time_boost;
  end

  assign local_time = now_ext[TIME_W-1:0];

  // Block ports
  logic [APB_ADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  logic in_valid;
  logic in_ready;
  buffer_t in_buffer;
  length_t in_length;
  logic [STREAM_W-1:0] in_stream;
  logic [PORT_W-1:0] in_ingress_port;
  logic [PORT_W-1:0] in_egress_port;
  logic in_class;
  timestamp_t in_arrival_time;
  longint unsigned in_arrival_unwrapped;

  logic [NUM_OFFERS-1:0] offer_valid;
  logic [NUM_OFFERS-1:0] offer_ready;
  logic [NUM_OFFERS*BUFFER_W-1:0] offer_buffer;
  logic [NUM_OFFERS*LENGTH_W-1:0] offer_length;
  logic [NUM_OFFERS*STREAM_W-1:0] offer_stream;
  logic [NUM_OFFERS*TIME_W-1:0] offer_eligibility_time;

  logic release_valid;
  logic release_ready;
  buffer_t release_buffer;

  nat_ats #(
      .NUM_PORTS(NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_GROUPS(NUM_GROUPS),
      .NUM_DESCRIPTORS(NUM_DESCRIPTORS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .local_time(local_time),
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
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_buffer(in_buffer),
      .in_length(in_length),
      .in_stream(in_stream),
      .in_ingress_port(in_ingress_port),
      .in_egress_port(in_egress_port),
      .in_class(in_class),
      .in_arrival_time(in_arrival_time),
      .offer_valid(offer_valid),
      .offer_ready(offer_ready),
      .offer_buffer(offer_buffer),
      .offer_length(offer_length),
      .offer_stream(offer_stream),
      .offer_eligibility_time(offer_eligibility_time),
      .release_valid(release_valid),
      .release_ready(release_ready),
      .release_buffer(release_buffer)
  );

  // Bus-functional models
  nat_apb_bfm #(
      .ADDR_W(APB_ADDR_W),
      .DATA_W(APB_DATA_W)
  ) apb (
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
      .pslverr(pslverr)
  );

  nat_relay_bfm #(
      .PORT_W  (PORT_W),
      .STREAM_W(STREAM_W)
  ) relay (
      .clk(clk),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_buffer(in_buffer),
      .in_length(in_length),
      .in_stream(in_stream),
      .in_ingress_port(in_ingress_port),
      .in_egress_port(in_egress_port),
      .in_class(in_class),
      .in_arrival_time(in_arrival_time),
      .in_arrival_unwrapped(in_arrival_unwrapped)
  );

  // Two 10 Gb/s ports, then 1 Gb/s ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : port
    nat_port_bfm #(
        .TENTHS_PER_BIT((p < FAST_PORTS) ? TENTHS_PER_BIT_10G : TENTHS_PER_BIT_1G)
    ) bfm (
        .clk(clk),
        .rst_n(rst_n),
        .line_step(line_step),
        .offer_valid(offer_valid[p*NUM_CLASSES+:NUM_CLASSES]),
        .offer_ready(offer_ready[p*NUM_CLASSES+:NUM_CLASSES]),
        .offer_length(offer_length[p*NUM_CLASSES*LENGTH_W+:NUM_CLASSES*LENGTH_W])
    );
  end

  nat_release_bfm release_sink (
      .clk(clk),
      .rst_n(rst_n),
      .release_valid(release_valid),
      .release_ready(release_ready)
  );

  nat_tb_checker #(
      .NUM_OFFERS(NUM_OFFERS),
      .PORT_W(PORT_W),
      .STREAM_W(STREAM_W)
  ) checker_0 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_buffer(in_buffer),
      .in_length(in_length),
      .in_stream(in_stream),
      .in_arrival_time(in_arrival_time),
      .offer_valid(offer_valid),
      .offer_ready(offer_ready),
      .release_valid(release_valid),
      .release_ready(release_ready),
      .release_buffer(release_buffer)
  );

  // Test state
  nat_model model;
  nat_random rng = new(1);
  string test_name = "";
  int unsigned seed = 1;
  string rate_log = "";
  int unsigned tb_errors = 0;
  int unsigned sweep_interval = SWEEP_INTERVAL_RESET;
  bit [BUFFER_W-1:0] next_buffer = 1;
  offer_record_t offers[$];
  bit [BUFFER_W-1:0] releases[$];
  longint unsigned ingress_count = 0;
  longint unsigned offer_count = 0;
  int unsigned resets = 0;
  longint unsigned reset_end_cycle = 0;
  longint unsigned last_ingress_cycle = 0;
  logic previous_rst_n = 1'b0;

  // Ingress and egress statistics of a measurement window
  bit measuring = 1'b0;
  longint unsigned measure_cycles = 0;
  longint unsigned measure_ready_low = 0;
  longint unsigned measure_ingress = 0;
  longint unsigned measure_offers = 0;

  // Event trace for failure analysis
  bit trace = 1'b0;

  // APB timing checks
  int unsigned apb_wait_cycles = 0;
  bit apb_release_blocked = 1'b0;

  function automatic void tb_error(string message);
    tb_errors++;
    if (tb_errors <= 50) $display("TB ERROR @%0d: %s", cycle, message);
  endfunction

  function automatic int unsigned key_of(int unsigned egress, int unsigned ingress, bit cls);
    return (egress << (PORT_W + 1)) | (ingress << 1) | cls;
  endfunction

  // One queue per key: queue = egress * 16 + ingress * 2 + class at the release size
  function automatic int unsigned queue_of(int unsigned egress, int unsigned ingress, bit cls);
    return egress * QUEUES_PER_PORT + ((ingress * NUM_CLASSES + cls) % QUEUES_PER_PORT);
  endfunction

  function automatic int unsigned stream_of_queue(int unsigned queue);
    return (queue * 5 + 100) % NUM_STREAMS;
  endfunction

  function automatic bit [BUFFER_W-1:0] new_buffer();
    new_buffer = next_buffer;
    next_buffer++;
    if (next_buffer == 0) next_buffer = 1;
  endfunction

  function automatic longint unsigned port_frame_time(int unsigned port, int unsigned length);
    // Line time of one frame in local-time LSB
    return (port < FAST_PORTS) ? 64'(length + FRAME_OVERHEAD) * 8 * NS / 10 :
        64'(length + FRAME_OVERHEAD) * 8 * NS;
  endfunction

  // Monitors
  always @(posedge clk) begin
    if (rst_n && model != null) begin
      model.local_time_sample(now_ext, cycle);
      for (int o = 0; o < NUM_OFFERS; o++) begin
        model.port_ready(o, offer_ready[o], cycle);
        model.offer_sample(o, offer_valid[o], offer_buffer[o*BUFFER_W+:BUFFER_W],
                           offer_length[o*LENGTH_W+:LENGTH_W], offer_stream[o*STREAM_W+:STREAM_W],
                           offer_eligibility_time[o*TIME_W+:TIME_W], cycle);

      end

      // Head-install tap
      for (int lane = 0; lane < HEAD_LANES; lane++) begin
        if (dut.head_bus.install_valid[lane]) begin
          if (trace)
            $display(
                "TRACE @%0d install lane %0d queue %0d, local time %h",
                cycle,
                lane,
                dut.head_bus.install_queue[lane],
                local_time
            );
          model.head_install(int'(dut.head_bus.install_queue[lane]), cycle);
        end
      end

      // Offers
      for (int o = 0; o < NUM_OFFERS; o++) begin
        if (offer_valid[o] && offer_ready[o]) begin
          offer_record_t record;
          record.port = o / NUM_CLASSES;
          record.cls = o[0];
          record.buffer = offer_buffer[o*BUFFER_W+:BUFFER_W];
          record.length = offer_length[o*LENGTH_W+:LENGTH_W];
          record.stream = offer_stream[o*STREAM_W+:STREAM_W];
          record.eligibility = offer_eligibility_time[o*TIME_W+:TIME_W];
          record.now = now_ext;
          record.cycle = cycle;
          offers.push_back(record);
          offer_count++;
          if (trace)
            $display(
                "TRACE @%0d offer %0d buffer %0d eligible %h, local time %h",
                cycle,
                o,
                record.buffer,
                record.eligibility,
                local_time
            );
          if (measuring) measure_offers++;
          model.offer(record.port, record.cls, record.buffer, LENGTH_W'(record.length),
                      record.stream, record.eligibility, now_ext, cycle);
        end
      end

      // Releases
      if (release_valid && release_ready) begin
        releases.push_back(release_buffer);
        if (trace) $display("TRACE @%0d release buffer %0d", cycle, release_buffer);
        model.release_seen(release_buffer, cycle);
      end

      // Ingress
      if (!previous_rst_n) reset_end_cycle = cycle;
      if (in_valid && in_ready) begin
        ingress_count++;
        last_ingress_cycle = cycle;
        if (trace)
          $display(
              "TRACE @%0d ingress buffer %0d stream %0d length %0d port %0d to %0d class %0d arrival %h, local time %h",
              cycle,
              in_buffer,
              in_stream,
              in_length,
              in_ingress_port,
              in_egress_port,
              in_class,
              in_arrival_time,
              local_time
          );
        if (measuring) measure_ingress++;
        model.ingress(in_buffer, in_length, int'(in_stream), int'(in_ingress_port),
                      int'(in_egress_port), in_class, in_arrival_unwrapped, now_ext, cycle);
      end

      // APB completions and their timing
      if (psel && penable) begin
        if (!release_ready) apb_release_blocked = 1'b1;
        if (pready) begin
          bit expect_error;
          bit [APB_DATA_W-1:0] expect_data;
          bit known;
          bit is_command;
          bit is_qmap;
          is_command = pwrite && paddr == REG_STREAM_COMMAND;
          is_qmap = pwrite && paddr >= REG_QMAP_BASE && paddr < REG_QUEUE_OCCUPANCY_BASE;
          if (!is_command && !is_qmap && apb_wait_cycles != 0) begin
            tb_error($sformatf("access to %h took %0d wait states", paddr, apb_wait_cycles));
          end
          if (is_command && !apb_release_blocked && apb_wait_cycles >= 256) begin
            tb_error($sformatf("stream command took %0d wait states", apb_wait_cycles));
          end
          if (is_qmap && !apb_release_blocked && apb_wait_cycles >= 64) begin
            tb_error($sformatf("qmap write took %0d wait states", apb_wait_cycles));
          end
          model.apb(pwrite, paddr, pwdata, pstrb, now_ext, expect_error, expect_data, known);
          if (pslverr !== expect_error) begin
            tb_error($sformatf(
                     "APB %s %h data %h: pslverr %b, model expects %b",
                     pwrite ? "write" : "read",
                     paddr,
                     pwdata,
                     pslverr,
                     expect_error
                     ));
          end
          if (!pwrite && known && prdata !== expect_data) begin
            tb_error($sformatf("APB read %h: %h, model expects %h", paddr, prdata, expect_data));
          end
          apb_wait_cycles = 0;
          apb_release_blocked = 1'b0;
        end else begin
          apb_wait_cycles++;
        end
      end

      if (measuring) begin
        measure_cycles++;
        if (!in_ready) measure_ready_low++;
      end
    end
    // The interface specification limits the step of local time
    if (rst_n && previous_rst_n && now_ext - previous_now >= 64'd1 << 40) begin
      tb_error($sformatf("local time stepped by %0d LSB in one cycle", now_ext - previous_now));
    end
    previous_now   = now_ext;
    previous_rst_n = rst_n;
  end

  // Clock and time control
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Test knobs change on the falling edge, so every process sees them from the same rising edge
  task automatic to_negedge();
    @(negedge clk);
  endtask

  task automatic freeze_time(bit frozen);
    time_frozen <= frozen;
    @(posedge clk);
  endtask

  // Largest fast-forward step the sweeper allows, with a factor of two in hand
  function automatic longint unsigned boost_limit();
    longint unsigned limit;
    if (sweep_interval == 0) return 0;
    limit = (64'd1 << 45) / (64'(NUM_STREAMS) * 64'(sweep_interval)) / 2;
    return (limit > TIME_STEP) ? limit - TIME_STEP : 0;
  endfunction

  task automatic advance_time(longint unsigned amount);
    longint unsigned step;
    longint unsigned limit;
    limit = boost_limit();
    if (limit == 0 && amount != 0) begin
      tb_error("fast-forward with the sweeper stopped or too slow");
      return;
    end
    while (amount != 0) begin
      step = (amount < limit) ? amount : limit;
      time_boost <= step;
      @(posedge clk);
      amount -= step;
    end
    time_boost <= 0;
    @(posedge clk);
  endtask

  // With a descriptor given, the relay presents it from the last reset cycle on, so it is
  // transferred in the first cycle after reset
  task automatic reset_block(int unsigned cycles = 8, bit early_descriptor = 1'b0,
                             descriptor_t descriptor = '{default: 0});
    rst_n <= 1'b0;
    @(posedge clk);
    model = new(NUM_PORTS, QUEUES_PER_PORT, NUM_STREAMS, NUM_GROUPS, NUM_DESCRIPTORS);

    // Every reset starts a fresh rate log, because stream state starts again
    if (rate_log != "") begin
      model.open_log((resets == 0) ? rate_log : $sformatf("%s.%0d", rate_log, resets));
    end
    resets++;
    sweep_interval = SWEEP_INTERVAL_RESET;
    repeat (cycles - 2) @(posedge clk);
    if (early_descriptor) relay.push(descriptor);
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic apb_write(bit [APB_ADDR_W-1:0] address, bit [APB_DATA_W-1:0] data,
                           output bit error);
    apb.write(address, data, error);
  endtask

  task automatic apb_read(bit [APB_ADDR_W-1:0] address, output bit [APB_DATA_W-1:0] data,
                          output bit error);
    apb.read(address, data, error);
  endtask

  task automatic read_status(output bit [7:0] code);
    bit [APB_DATA_W-1:0] data;
    bit error;
    apb.read(REG_STATUS, data, error);
    code = data[7:0];
  endtask

  task automatic expect_status(bit [7:0] code, string what);
    bit [7:0] seen;
    bit error;
    read_status(seen);
    if (seen != code) tb_error($sformatf("%s: status %0d, expected %0d", what, seen, code));
    apb.write(REG_STATUS, 0, error);
  endtask

  // Firmware calls
  function automatic string rate_text(real ns_per_bit);
    return $sformatf("%0.6f", ns_per_bit);
  endfunction

  task automatic sched_set(int unsigned stream, real ns_per_bit, int unsigned cbs_bits,
                           int unsigned group, bit enable = 1'b1, bit expect_ok = 1'b1);
    bit ok = 1'b1;
    bit [APB_DATA_W-1:0] data;
    longint operation;
    for (int index = 0;; index++) begin
      operation = nat_fw_sched_set(stream, ns_per_bit, cbs_bits, group, enable, index);
      if (!operation[OP_VALID_BIT]) break;
      apb.operation(operation, ok, data);
    end
    if (ok) model.set_requested_rate(stream, rate_text(ns_per_bit));
    if (ok != expect_ok) begin
      tb_error($sformatf(
               "sched_set(%0d, %f, %0d, %0d) %s",
               stream,
               ns_per_bit,
               cbs_bits,
               group,
               ok ? "accepted, refusal expected" : "refused"
               ));
    end
  endtask

  task automatic group_set(int unsigned group, int unsigned max_residence_ns, bit expect_ok = 1'b1);
    bit ok = 1'b1;
    bit [APB_DATA_W-1:0] data;
    longint operation;
    for (int index = 0;; index++) begin
      operation = nat_fw_group_set(group, max_residence_ns, index);
      if (!operation[OP_VALID_BIT]) break;
      apb.operation(operation, ok, data);
    end
    if (ok != expect_ok)
      tb_error($sformatf(
               "group_set(%0d, %0d) %s",
               group,
               max_residence_ns,
               ok ? "accepted, refusal expected" : "refused"
               ));
  endtask

  task automatic qmap(int unsigned egress, int unsigned ingress, bit cls, int unsigned queue,
                      bit expect_ok = 1'b1);
    bit ok = 1'b1;
    bit [APB_DATA_W-1:0] data;
    longint operation;
    for (int index = 0;; index++) begin
      operation = nat_fw_qmap(egress, ingress, cls, queue, index);
      if (!operation[OP_VALID_BIT]) break;
      apb.operation(operation, ok, data);
    end
    if (ok != expect_ok)
      tb_error($sformatf(
               "qmap(%0d, %0d, %0d, %0d) %s",
               egress,
               ingress,
               cls,
               queue,
               ok ? "accepted, refusal expected" : "refused"
               ));
  endtask

  task automatic qmap_clear(int unsigned egress, int unsigned ingress, bit cls);
    bit ok = 1'b1;
    bit [APB_DATA_W-1:0] data;
    longint operation;
    for (int index = 0;; index++) begin
      operation = nat_fw_qmap_clear(egress, ingress, cls, index);
      if (!operation[OP_VALID_BIT]) break;
      apb.operation(operation, ok, data);
    end
    if (!ok) tb_error($sformatf("qmap_clear(%0d, %0d, %0d) refused", egress, ingress, cls));
  endtask

  task automatic stream_op(int unsigned stream, stream_op_e op, bit expect_ok = 1'b1);
    bit ok = 1'b1;
    bit [APB_DATA_W-1:0] data;
    longint operation;
    for (int index = 0;; index++) begin
      operation = nat_fw_stream_op(stream, int'(op), index);
      if (!operation[OP_VALID_BIT]) break;
      apb.operation(operation, ok, data);
    end
    if (ok != expect_ok)
      tb_error(
          $sformatf(
          "stream op %s on %0d %s", op.name(), stream, ok ? "accepted, refusal expected" : "refused"
          ));
  endtask

  // Stream READ: pass, discard, config, bucket
  task automatic stream_read(int unsigned stream, output bit [31:0] pass, output bit [31:0] discard,
                             output bit [31:0] config_value, output bit [47:0] bucket);
    bit ok = 1'b1;
    bit [APB_DATA_W-1:0] data;
    bit [APB_DATA_W-1:0] results[$];
    longint operation;
    for (int index = 0;; index++) begin
      operation = nat_fw_stream_read(stream, index);
      if (!operation[OP_VALID_BIT]) break;
      apb.operation(operation, ok, data);
      if (operation[OP_READ_BIT]) results.push_back(data);
    end
    if (!ok || results.size() < 5) begin
      tb_error($sformatf("stream READ of %0d failed", stream));
      pass = 0;
      discard = 0;
      config_value = 0;
      bucket = 0;
      return;
    end
    pass = results[0];
    discard = results[1];
    config_value = results[2];
    bucket = {results[4][15:0], results[3]};
  endtask

  task automatic set_sweep_interval(int unsigned cycles);
    bit ok = 1'b1;
    bit [APB_DATA_W-1:0] data;
    longint operation;
    for (int index = 0;; index++) begin
      operation = nat_fw_sweep_interval(cycles, index);
      if (!operation[OP_VALID_BIT]) break;
      apb.operation(operation, ok, data);
    end
    if (!ok) tb_error("sweep interval write refused");
    else sweep_interval = cycles;
  endtask

  // Sweep interval write that must be refused, leaving the register and the sweeper alone
  task automatic expect_sweep_refused(bit [APB_DATA_W-1:0] value, string what);
    bit [APB_DATA_W-1:0] previous;
    bit [APB_DATA_W-1:0] after;
    bit error;
    apb_read(REG_SWEEP_INTERVAL, previous, error);
    apb_write(REG_SWEEP_INTERVAL, value, error);
    if (!error) tb_error($sformatf("%s: SWEEP_INTERVAL write of %h accepted", what, value));
    apb_read(REG_SWEEP_INTERVAL, after, error);
    if (after != previous)
      tb_error(
          $sformatf(
          "%s: SWEEP_INTERVAL reads %h after the refused write, %h before", what, after, previous));
    expect_status(ERROR_SWEEP_RANGE, what);
  endtask

  // Counter read-back against the model
  task automatic check_stream_counters(int unsigned stream);
    bit [31:0] pass;
    bit [31:0] discard;
    bit [31:0] config_value;
    bit [47:0] bucket;
    stream_read(stream, pass, discard, config_value, bucket);
    if (pass != model.expected_pass(stream) || discard != model.expected_discard(stream)) begin
      tb_error($sformatf(
               "stream %0d counters pass %0d discard %0d, model %0d %0d",
               stream,
               pass,
               discard,
               model.expected_pass(
                   stream
               ),
               model.expected_discard(
                   stream
               )
               ));
    end
  endtask

  task automatic check_global_counters();
    bit [31:0] data;
    bit error;
    apb_read(REG_COUNT_UNCONFIGURED, data, error);
    if (data != model.expected_unconfigured())
      tb_error($sformatf("unconfigured count %0d, model %0d", data, model.expected_unconfigured()));
    apb_read(REG_COUNT_UNMAPPED, data, error);
    if (data != model.expected_unmapped())
      tb_error($sformatf("unmapped count %0d, model %0d", data, model.expected_unmapped()));
    apb_read(REG_COUNT_ARRIVAL, data, error);
    if (data != model.expected_arrival())
      tb_error($sformatf("arrival count %0d, model %0d", data, model.expected_arrival()));
    apb_read(REG_COUNT_POOL, data, error);
    if (data != model.expected_pool())
      tb_error($sformatf("pool count %0d, model %0d", data, model.expected_pool()));
  endtask

  task automatic expect_pool_full(string what);
    bit [31:0] data;
    bit error;

    // Credits come back a few cycles after the last transfer
    wait_cycles(NUM_QUEUES + 8);
    apb_read(REG_POOL_FREE, data, error);
    if (data != NUM_DESCRIPTORS)
      tb_error($sformatf("%s: POOL_FREE %0d, expected %0d", what, data, NUM_DESCRIPTORS));
  endtask

  // Relay helpers
  function automatic void send(bit [BUFFER_W-1:0] buffer, int unsigned length, int unsigned stream,
                               int unsigned ingress, int unsigned egress, bit cls,
                               longint unsigned arrival, int unsigned delay = 0);
    descriptor_t descriptor;
    descriptor.buffer = buffer;
    descriptor.length = length;
    descriptor.stream = stream;
    descriptor.ingress = ingress;
    descriptor.egress = egress;
    descriptor.cls = cls;
    descriptor.arrival = arrival;
    descriptor.delay = delay;
    relay.push(descriptor);
  endfunction

  function automatic int find_offer(bit [BUFFER_W-1:0] buffer, int port = -1);
    foreach (offers[i]) begin
      if (offers[i].buffer == buffer && (port < 0 || offers[i].port == port)) return i;
    end
    return -1;
  endfunction

  // Wait for the transfer of a buffer, at most the given number of cycles
  task automatic wait_offer(bit [BUFFER_W-1:0] buffer, int port, int unsigned limit,
                            output int index);
    for (int unsigned waited = 0; waited < limit; waited++) begin
      index = find_offer(buffer, port);
      if (index >= 0) return;
      @(posedge clk);
    end
    index = find_offer(buffer, port);
  endtask

  function automatic int count_releases(bit [BUFFER_W-1:0] buffer);
    int count = 0;
    foreach (releases[i]) if (releases[i] == buffer) count++;
    return count;
  endfunction

  // Wait until every kept frame has been offered, moving time on if it must
  task automatic drain(longint unsigned step, int unsigned rounds = 2000);
    bit [31:0] data;
    bit error;
    relay.wait_idle();
    wait_cycles(40);
    for (int round = 0; round < rounds; round++) begin
      apb_read(REG_POOL_FREE, data, error);
      if (data == NUM_DESCRIPTORS) break;
      if (step != 0) advance_time(step);
      else wait_cycles(200);
    end
    wait_cycles(100);
    apb_read(REG_POOL_FREE, data, error);
    if (data != NUM_DESCRIPTORS)
      tb_error($sformatf("drain: POOL_FREE %0d, expected %0d", data, NUM_DESCRIPTORS));
  endtask

  function automatic void set_ports(bit enable, int unsigned backpressure = 0);
    port[0].bfm.enable = enable;
    port[0].bfm.backpressure_percent = backpressure;
    port[1].bfm.enable = enable;
    port[1].bfm.backpressure_percent = backpressure;
    port[2].bfm.enable = enable;
    port[2].bfm.backpressure_percent = backpressure;
    port[3].bfm.enable = enable;
    port[3].bfm.backpressure_percent = backpressure;
    port[4].bfm.enable = enable;
    port[4].bfm.backpressure_percent = backpressure;
    port[5].bfm.enable = enable;
    port[5].bfm.backpressure_percent = backpressure;
    port[6].bfm.enable = enable;
    port[6].bfm.backpressure_percent = backpressure;
    port[7].bfm.enable = enable;
    port[7].bfm.backpressure_percent = backpressure;
  endfunction

  function automatic void set_port_enable(int unsigned p, bit enable);
    case (p)
      0: port[0].bfm.enable = enable;
      1: port[1].bfm.enable = enable;
      2: port[2].bfm.enable = enable;
      3: port[3].bfm.enable = enable;
      4: port[4].bfm.enable = enable;
      5: port[5].bfm.enable = enable;
      6: port[6].bfm.enable = enable;
      default: port[7].bfm.enable = enable;
    endcase
  endfunction

  function automatic void set_ports_unlimited(bit unlimited);
    port[0].bfm.unlimited = unlimited;
    port[1].bfm.unlimited = unlimited;
    port[2].bfm.unlimited = unlimited;
    port[3].bfm.unlimited = unlimited;
    port[4].bfm.unlimited = unlimited;
    port[5].bfm.unlimited = unlimited;
    port[6].bfm.unlimited = unlimited;
    port[7].bfm.unlimited = unlimited;
  endfunction

  // Line-rate traffic generator
  typedef enum int {
    TRAFFIC_OFF,
    TRAFFIC_LINE_RATE,
    TRAFFIC_SINGLE_KEY,
    TRAFFIC_SATURATE
  } traffic_e;

  traffic_e traffic = TRAFFIC_OFF;
  int unsigned traffic_length = 64;
  int unsigned traffic_ports = 8'hFF;
  int unsigned traffic_egress = 0;
  bit traffic_class = 1'b0;
  int unsigned traffic_pairs = 0;
  longint unsigned traffic_wall = 0;
  longint unsigned traffic_next[NUM_PORTS];
  longint unsigned traffic_count[NUM_PORTS];
  longint unsigned traffic_total = 0;

  function automatic void start_traffic(traffic_e mode);
    foreach (traffic_next[p]) begin
      traffic_next[p]  = traffic_wall + rng.below(32) * CYCLE_TENTHS;
      traffic_count[p] = 0;
    end
    traffic = mode;
  endfunction

  function automatic void traffic_frame(int unsigned ingress, longint unsigned count);
    int unsigned egress;
    bit cls;
    bit [BUFFER_W-1:0] buffer;
    case (traffic)
      TRAFFIC_LINE_RATE: begin
        if (ingress < FAST_PORTS) begin
          egress = count % FAST_PORTS;
          cls = (count / FAST_PORTS) % 2;
        end else begin
          egress = FAST_PORTS + (ingress - FAST_PORTS + count) % (NUM_PORTS - FAST_PORTS);
          cls = (count / (NUM_PORTS - FAST_PORTS)) % 2;
        end
      end
      TRAFFIC_SINGLE_KEY: begin
        egress = traffic_egress;
        cls = traffic_class;
      end
      default: begin
        egress = count % NUM_PORTS;
        ingress = (count / NUM_PORTS) % NUM_PORTS;
        cls = (count / (NUM_PORTS * NUM_PORTS)) % 2;
      end
    endcase
    buffer = new_buffer();
    send(buffer, traffic_length, stream_of_queue(queue_of(egress, ingress, cls)), ingress, egress,
         cls, now_ext);
    traffic_total++;
  endfunction

  always @(posedge clk) begin
    traffic_wall += CYCLE_TENTHS;
    if (traffic == TRAFFIC_SATURATE) begin
      if (relay.pending.size() < 4) begin
        traffic_frame(0, traffic_total);
      end
    end else if (traffic != TRAFFIC_OFF) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (traffic_ports[p] && traffic_next[p] <= traffic_wall) begin
          longint unsigned line;
          line = 64'(traffic_length + FRAME_OVERHEAD) * 8 *
              ((p < FAST_PORTS) ? TENTHS_PER_BIT_10G : TENTHS_PER_BIT_1G);
          traffic_frame(p, traffic_count[p]);
          traffic_count[p]++;
          if (traffic_pairs != 0) begin
            traffic_frame(p, traffic_count[p]);
            traffic_count[p]++;
            line = 2 * line;
          end
          traffic_next[p] += line;
        end
      end
    end
  end

  // Configuration shared by several tests: one fast stream per key, all eligible on arrival
  task automatic configure_all_keys(real ns_per_bit, int unsigned cbs_bits, int unsigned mrt_ns);
    for (int e = 0; e < NUM_PORTS; e++) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          int unsigned queue;
          int unsigned stream;
          queue  = queue_of(e, i, c);
          stream = stream_of_queue(queue);
          sched_set(stream, ns_per_bit, cbs_bits, queue % NUM_GROUPS);
          group_set(queue % NUM_GROUPS, mrt_ns);
          qmap(e, i, c, queue);
        end
      end
    end
  endtask

  // Tests

  task automatic test_example();
    bit [BUFFER_W-1:0] buffers[3];
    longint unsigned arrival[3];
    longint unsigned gap;
    longint unsigned recovery;
    bit [31:0] pass;
    bit [31:0] discard;
    bit [31:0] config_value;
    bit [47:0] bucket;
    bit [31:0] data;
    bit error;
    int index;

    set_sweep_interval(64);
    sched_set(17, 500.0, 12176, 57);
    group_set(57, 10000000);
    qmap(3, 5, 1, 57);

    // Allocation rules
    qmap(3, 4, 1, 57, 1'b0);
    expect_status(ERROR_QMAP_OWNED, "second ingress port on queue 57");
    qmap(3, 5, 0, 57, 1'b0);
    expect_status(ERROR_QMAP_OWNED, "second class on queue 57");
    qmap(4, 5, 1, 57, 1'b0);
    expect_status(ERROR_QMAP_PORT, "queue 57 for egress port 4");
    apb_read(REG_QUEUE_OWNER_BASE + 12'(4 * 57), data, error);
    if (data != 32'h8000_0351) tb_error($sformatf("owner of queue 57 reads %h", data));

    // Three back-to-back 1,522-byte frames on a 1 Gb/s port
    gap = port_frame_time(5, 1522);
    recovery = 64'd12176 * 500 * NS;
    for (int k = 0; k < 3; k++) begin
      arrival[k] = now_ext - 3 * gap + k * gap;
      buffers[k] = new_buffer();
      send(buffers[k], 1522, 17, 5, 3, 1'b1, arrival[k]);
    end
    relay.wait_idle();
    wait_cycles(200);

    index = find_offer(buffers[0], 3);
    if (index < 0) tb_error("frame 1 not offered on arrival");
    else if (offers[index].eligibility != arrival[0][TIME_W-1:0] || !offers[index].cls)
      tb_error(
          $sformatf(
          "frame 1 eligible at %h, expected %h", offers[index].eligibility, arrival[0][TIME_W-1:0]
          ));
    if (find_offer(buffers[1]) >= 0) tb_error("frame 2 offered before its eligibility time");
    if (count_releases(buffers[2]) != 1) tb_error("frame 3 not released once");
    if (count_releases(buffers[0]) != 0 || count_releases(buffers[1]) != 0)
      tb_error("kept frame released");

    stream_read(17, pass, discard, config_value, bucket);
    if (pass != 2 || discard != 1)
      tb_error($sformatf("stream 17 pass %0d discard %0d", pass, discard));
    if (bucket != TIME_W'(arrival[0] + recovery))
      tb_error($sformatf("stream 17 bucket %h, expected %h", bucket, TIME_W'(arrival[0] + recovery)
               ));

    // Second frame after 6.088 ms
    advance_time(recovery);

    // Port 3 is still sending frame 1 at 1 Gb/s for about 5,900 cycles
    wait_offer(buffers[1], 3, 8000, index);
    if (index < 0) tb_error($sformatf("frame 2 not offered by local time %h", local_time));
    else begin
      if (offers[index].eligibility != TIME_W'(arrival[0] + recovery))
        tb_error($sformatf(
                 "frame 2 eligible at %h, expected %h",
                 offers[index].eligibility,
                 TIME_W'(arrival[0] + recovery)
                 ));
      if (offers[index].now < arrival[0] + recovery) tb_error("frame 2 offered early");
    end
    expect_pool_full("example end");
    check_global_counters();
  endtask

  // Same example, each frame copied to ports 3 and 4, then copies split by another frame
  task automatic test_copies();
    bit [BUFFER_W-1:0] buffers[3];
    bit [BUFFER_W-1:0] other;
    longint unsigned gap;
    longint unsigned recovery;
    longint unsigned start;
    int first;
    int second;

    set_sweep_interval(64);
    sched_set(17, 500.0, 12176, 57);
    group_set(57, 10000000);
    qmap(3, 5, 1, 57);
    qmap(4, 5, 1, 65);
    gap = port_frame_time(5, 1522);
    recovery = 64'd12176 * 500 * NS;
    start = now_ext - 3 * gap;
    for (int k = 0; k < 3; k++) begin
      buffers[k] = new_buffer();
      send(buffers[k], 1522, 17, 5, 3, 1'b1, start + k * gap);
      send(buffers[k], 1522, 17, 5, 4, 1'b1, start + k * gap);
    end
    relay.wait_idle();
    wait_cycles(200);
    if (count_releases(buffers[2]) != 2) tb_error("both copies of frame 3 must be released");
    advance_time(recovery);
    for (int k = 0; k < 2; k++) begin
      wait_offer(buffers[k], 3, 8000, first);
      wait_offer(buffers[k], 4, 8000, second);
      if (first < 0 || second < 0) tb_error($sformatf("copies of frame %0d not offered", k + 1));
      else if (offers[first].eligibility != offers[second].eligibility)
        tb_error($sformatf(
                 "copies of frame %0d eligible at %h and %h",
                 k + 1,
                 offers[first].eligibility,
                 offers[second].eligibility
                 ));
    end

    // Copies separated by another frame are shaped on their own
    sched_set(19, 8.0, 8 * 1000, 58);
    group_set(58, 1000000);
    advance_time(2 * MS);
    other = new_buffer();
    buffers[0] = new_buffer();
    start = now_ext - 10 * US;
    send(buffers[0], 1000, 19, 5, 3, 1'b1, start);
    send(other, 64, 17, 5, 3, 1'b1, start + US);
    send(buffers[0], 1000, 19, 5, 4, 1'b1, start);
    send(buffers[0], 1000, 19, 5, 3, 1'b1, start);
    drain(100 * US);
    check_stream_counters(17);
    check_stream_counters(19);
    check_global_counters();
  endtask

  task automatic test_random();
    int unsigned frames;
    int unsigned configured[$];
    frames = 3000;
    void'($value$plusargs("FRAMES=%d", frames));

    set_ports(1'b1, 20);
    release_sink.backpressure_percent = 30;
    relay.idle_percent = 20;
    apb.idle_max = 2;
    set_sweep_interval(256);

    // One stream per queue, random rates, bursts and groups
    for (int e = 0; e < NUM_PORTS; e++) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          int unsigned queue;
          int unsigned stream;
          int unsigned group;
          real ns_per_bit;
          int unsigned cbs;
          queue  = queue_of(e, i, c);
          stream = stream_of_queue(queue);
          group  = rng.below(NUM_GROUPS);
          case (rng.below(
              4
          ))
            0: ns_per_bit = 0.1;
            1: ns_per_bit = 0.8 + real'(rng.below(1000)) / 1000.0;
            2: ns_per_bit = 1.0 + real'(rng.below(4000)) / 1000.0;
            default: ns_per_bit = 0.05 + real'(rng.below(100)) / 1000.0;
          endcase
          cbs = rng.percent(10) ? 8 * rng.range(64, 600) : 8 * rng.range(1522, 6000);
          if (!rng.percent(5)) begin
            sched_set(stream, ns_per_bit, cbs, group, !rng.percent(3));
            configured.push_back(stream);
          end
          group_set(group, rng.range(20000, 2000000));
          if (!rng.percent(5)) qmap(e, i, c, queue);
        end
      end
    end

    // Traffic on every port and class, with copies and a few bad arrivals
    for (int f = 0; f < frames; f++) begin
      int unsigned ingress;
      int unsigned egress;
      bit cls;
      int unsigned stream;
      int unsigned length;
      longint unsigned arrival;
      bit [BUFFER_W-1:0] buffer;
      ingress = rng.below(NUM_PORTS);
      egress = rng.below(NUM_PORTS);
      cls = rng.below(2);
      stream = rng.percent(3) ? rng.below(NUM_STREAMS) :
          stream_of_queue(queue_of(egress, ingress, cls));
      length = rng.percent(5) ? rng.range(1523, 9000) : rng.range(64, 1522);
      arrival = now_ext - rng.below(2000) * NS;
      if (rng.percent(1)) arrival = now_ext + MS;
      if (rng.percent(1)) arrival = now_ext - (64'd1 << 40) - MS;
      buffer = new_buffer();
      send(buffer, length, stream, ingress, egress, cls, arrival, rng.percent(50) ? rng.below(40
           ) : 0);
      if (rng.percent(5))
        send(buffer, length, stream, ingress, (egress + 1) % NUM_PORTS, cls, arrival);
      if (f % 200 == 199) begin
        bit [31:0] data;
        bit error;
        relay.wait_idle();
        apb_read(REG_QUEUE_OCCUPANCY_BASE + 12'(4 * rng.below(NUM_QUEUES)), data, error);
        apb_read(REG_POOL_FREE, data, error);
      end
    end
    drain(20 * US);
    foreach (configured[i]) check_stream_counters(configured[i]);
    check_global_counters();
  endtask

  task automatic test_line_rate();
    int unsigned warmup;
    int unsigned window;
    real fraction;
    real line_rate;
    real saturated_rate;
    real ingress_rate;
    warmup = 20000;
    window = 100000;
    void'($value$plusargs("WARMUP=%d", warmup));
    void'($value$plusargs("WINDOW=%d", window));

    configure_all_keys(0.05, 100000, 1000000);

    // All eight ports at line rate
    traffic_length = 64;
    start_traffic(TRAFFIC_LINE_RATE);
    wait_cycles(warmup);
    measuring = 1'b1;
    wait_cycles(window);
    measuring = 1'b0;
    fraction = 100.0 * real'(measure_ready_low) / real'(measure_cycles);
    line_rate = real'(measure_offers) * 480.0 / real'(measure_cycles);
    ingress_rate = real'(measure_ingress) * 480.0 / real'(measure_cycles);
    $display("METRIC ingress_ready_low_fraction %0.3f %% target < 1", fraction);
    $display("INFO line-rate phase: ingress %0.3f Mfps, offers %0.3f Mfps over %0d cycles",
             ingress_rate, line_rate, measure_cycles);
    traffic = TRAFFIC_OFF;
    drain(0);

    // Ingress saturated and every port always ready, so the pipeline sets the rate
    measure_cycles = 0;
    measure_ready_low = 0;
    measure_ingress = 0;
    measure_offers = 0;
    set_ports_unlimited(1'b1);
    start_traffic(TRAFFIC_SATURATE);
    wait_cycles(warmup / 4);
    measuring = 1'b1;
    wait_cycles(window / 4);
    measuring = 1'b0;
    saturated_rate = real'(measure_offers) * 480.0 / real'(measure_cycles);
    $display("INFO saturated phase: ingress %0.3f Mfps, offers %0.3f Mfps",
             real'(measure_ingress) * 480.0 / real'(measure_cycles), saturated_rate);
    $display("METRIC frame_rate %0.2f Mfps target >= 38.7", saturated_rate);
    traffic = TRAFFIC_OFF;
    drain(0);
    set_ports_unlimited(1'b0);
    if (fraction >= 1.0) tb_error("ingress ready low on 1% of cycles or more at line rate");
    if (saturated_rate < 38.7) tb_error("frame rate below 38.7 Mfps");
  endtask

  // One 10 Gb/s port fed from one queue at depth 1 to 2, then enqueues around a dequeue
  task automatic test_dr1_single_queue();
    int unsigned queue;
    int unsigned stream;
    longint unsigned target;

    queue  = queue_of(0, 0, 1);
    stream = stream_of_queue(queue);
    sched_set(stream, 0.05, 100000, 3);
    group_set(3, 1000000);
    qmap(0, 0, 1, queue);

    traffic_length = 64;
    traffic_ports  = 1;
    traffic_egress = 0;
    traffic_class  = 1'b1;
    start_traffic(TRAFFIC_SINGLE_KEY);
    wait_cycles(12000);
    traffic_pairs = 1;
    wait_cycles(12000);
    traffic = TRAFFIC_OFF;
    traffic_pairs = 0;
    drain(0);

    // Enqueue at every offset around the dequeue of a one- and two-frame queue
    for (int depth = 1; depth <= 2; depth++) begin
      for (int offset = -16; offset <= 24; offset++) begin
        to_negedge();
        set_port_enable(0, 1'b0);
        for (int k = 0; k < depth; k++) send(new_buffer(), 64, stream, 0, 0, 1'b1, now_ext);
        wait_cycles(80);
        target = offer_count + 1;
        if (offset < 0) begin
          to_negedge();
          send(new_buffer(), 64, stream, 0, 0, 1'b1, now_ext);
          repeat (-offset) @(negedge clk);
          set_port_enable(0, 1'b1);
        end else begin
          to_negedge();
          set_port_enable(0, 1'b1);
          repeat (offset) @(negedge clk);
          send(new_buffer(), 64, stream, 0, 0, 1'b1, now_ext);
        end
        while (offer_count < target) @(negedge clk);
        set_port_enable(0, 1'b0);
        wait_cycles(60);
        to_negedge();
        set_port_enable(0, 1'b1);
        relay.wait_idle();
        wait_cycles(200);
      end
    end
    drain(0);
    check_stream_counters(stream);
  endtask

  // Over-rate stream backlogged on one queue
  task automatic test_dr2_backlog();
    int unsigned queue;
    int unsigned stream;
    longint unsigned gap;
    longint unsigned start;

    set_sweep_interval(64);
    queue  = queue_of(3, 2, 1);
    stream = stream_of_queue(queue);
    sched_set(stream, 10.0, 2 * 8000, 9);
    group_set(9, 268435455);
    qmap(3, 2, 1, queue);
    gap   = port_frame_time(2, 1000);
    start = now_ext - 41 * gap;
    for (int k = 0; k < 40; k++) send(new_buffer(), 1000, stream, 2, 3, 1'b1, start + k * gap);
    relay.wait_idle();
    wait_cycles(100);
    advance_time(1600 * US);
    port[3].bfm.backpressure_percent = 20;
    advance_time(1600 * US);
    port[3].bfm.backpressure_percent = 0;
    drain(50 * US);
    check_stream_counters(stream);
  endtask

  // Every offer held, several eligible heads per port and class, then all readies together
  task automatic test_dr7_release_all();
    int unsigned frames;
    configure_all_keys(0.05, 100000, 1000000);
    for (int phase = 0; phase < 2; phase++) begin
      set_ports_unlimited(phase == 0);
      to_negedge();
      set_ports(1'b0);
      frames = 0;
      for (int e = 0; e < NUM_PORTS; e++) begin
        for (int i = 0; i < 4; i++) begin
          for (int c = 0; c < NUM_CLASSES; c++) begin
            for (int k = 0; k < 3; k++) begin
              send(new_buffer(), rng.range(64, 200), stream_of_queue(queue_of(e, i, c)), i, e, c,
                   now_ext);
              frames++;
            end
          end
        end
      end
      relay.wait_idle();
      wait_cycles(400);
      if (offer_count != 0 && phase == 0) tb_error("offer taken while every ready was low");
      to_negedge();
      set_ports(1'b1);
      drain(0);
    end
    set_ports_unlimited(1'b0);
    expect_pool_full("after release of all offers");
    for (int q = 0; q < NUM_QUEUES; q++) begin
      bit [31:0] data;
      bit error;
      apb_read(REG_QUEUE_OCCUPANCY_BASE + 12'(4 * q), data, error);
      if (data != 0) tb_error($sformatf("queue %0d occupancy %0d at the end", q, data));
    end
  endtask

  // A stream idle for three seconds across the 48-bit wrap
  task automatic test_wrap();
    int unsigned queue;
    longint unsigned gap;
    longint unsigned start;
    bit [BUFFER_W-1:0] first_after;
    int index;

    queue = queue_of(4, 6, 0);
    sched_set(90, 1.0, 3 * 8 * 1500, 90);
    sched_set(91, 2.0, 2 * 8 * 1500, 90);
    group_set(90, 10000000);
    qmap(4, 6, 0, queue);
    qmap(4, 7, 0, queue_of(4, 7, 0));
    gap   = port_frame_time(6, 1500);
    start = now_ext - 21 * gap;
    for (int k = 0; k < 20; k++) begin
      send(new_buffer(), 1500, 90, 6, 4, 1'b0, start + k * gap);
      if (k % 4 == 0) send(new_buffer(), 1500, 91, 7, 4, 1'b0, start + k * gap);
    end
    set_sweep_interval(64);
    drain(20 * US);

    // Idle across the wrap
    set_sweep_interval(16);
    if ((now_ext >> TIME_W) == ((now_ext + 3 * SECOND) >> TIME_W))
      tb_error("wrap test does not cross the wrap");
    advance_time(3 * SECOND);
    set_sweep_interval(64);
    first_after = new_buffer();
    start = now_ext - US;
    send(first_after, 1500, 90, 6, 4, 1'b0, start);
    for (int k = 1; k < 20; k++) begin
      send(new_buffer(), 1500, 90, 6, 4, 1'b0, start + k * gap);
      if (k % 4 == 0) send(new_buffer(), 1500, 91, 7, 4, 1'b0, start + k * gap);
    end
    relay.wait_idle();
    wait_cycles(200);
    index = find_offer(first_after, 4);
    if (index < 0) tb_error("first frame after the idle time not offered on arrival");
    else if (offers[index].eligibility != start[TIME_W-1:0])
      tb_error($sformatf(
               "first frame after the idle time eligible at %h, expected %h",
               offers[index].eligibility,
               start[TIME_W-1:0]
               ));
    drain(20 * US);
    check_stream_counters(90);
    check_stream_counters(91);
  endtask

  // Streams 17 and 18 of group 57 back to back at several spacings
  task automatic test_back_to_back();
    int orders[4][3] = '{'{17, 18, -1}, '{17, 18, 17}, '{17, 17, 18}, '{18, 17, 17}};
    int gaps[4] = '{1, 2, 4, 6};
    set_sweep_interval(64);
    sched_set(17, 8.0, 2 * 8 * 512, 57);
    sched_set(18, 4.0, 3 * 8 * 512, 57);
    sched_set(19, 2.0, 2 * 8 * 512, 57);
    group_set(57, 1000000);
    qmap(3, 5, 1, 57);
    qmap(3, 4, 1, 56);
    for (int round = 0; round < 3; round++) begin
      foreach (gaps[g]) begin
        foreach (orders[o]) begin
          for (int k = 0; k < 3; k++) begin
            int stream;
            stream = orders[o][k];
            if (stream < 0) continue;
            if (round == 2 && stream == 18) stream = 19;
            send(new_buffer(), rng.range(64, 512), stream, (stream == 17) ? 5 : 4, 3, 1'b1,
                 now_ext - rng.below(100) * NS, (k == 0) ? 0 : gaps[g] - 1);
          end
          relay.wait_idle();
          wait_cycles(20 + rng.below(200));
        end
      end
      advance_time(2 * MS);
    end
    drain(50 * US);
    check_stream_counters(17);
    check_stream_counters(18);
    check_stream_counters(19);
  endtask

  // Eligibility one LSB either side of arrival plus maximum residence time
  task automatic test_residence_boundary();
    longint unsigned recovery;
    longint unsigned residence;
    longint unsigned first;
    bit [31:0] pass;
    bit [31:0] discard;
    bit [31:0] config_value;
    bit [47:0] bucket;

    recovery  = 64'd512 * 8 * NS;
    residence = 64'd1000 * NS;
    qmap(2, 2, 1, queue_of(2, 2, 1));
    for (int k = 0; k < 3; k++) begin
      sched_set(20 + k, 8.0, 512, 20 + k);
      group_set(20 + k, 1000);
    end
    first = now_ext - 20 * US;
    for (int k = 0; k < 3; k++) begin
      send(new_buffer(), 64, 20 + k, 2, 2, 1'b1, first);
      send(new_buffer(), 64, 20 + k, 2, 2, 1'b1, first + recovery - residence + k - 1);
    end
    drain(0);
    for (int k = 0; k < 3; k++) begin
      stream_read(20 + k, pass, discard, config_value, bucket);
      if (pass != ((k == 0) ? 1 : 2) || discard != ((k == 0) ? 1 : 0))
        tb_error($sformatf(
                 "residence %s: stream %0d pass %0d discard %0d",
                 (k == 0) ? "one LSB late" : (k == 1) ? "exact" : "one LSB early",
                 20 + k,
                 pass,
                 discard
                 ));
    end
  endtask

  // A frame exactly one committed burst long, and one byte longer
  task automatic test_burst_boundary();
    bit [BUFFER_W-1:0] buffers[6];
    longint unsigned recovery;
    longint unsigned start;
    bit [31:0] pass;
    bit [31:0] discard;
    bit [31:0] config_value;
    bit [47:0] bucket;
    int index;
    int kept;

    recovery = 64'd5600 * NS;
    sched_set(30, 1.0, 5600, 30);
    sched_set(31, 0.7, 8 * 64, 31);
    group_set(30, 1000000);
    group_set(31, 1000000);
    qmap(5, 3, 0, queue_of(5, 3, 0));
    start = now_ext - 5 * US;
    for (int k = 0; k < 6; k++) begin
      buffers[k] = new_buffer();
      send(buffers[k], (k == 1) ? 701 : 700, 30, 3, 5, 1'b0, start + k * 100 * NS);
    end
    for (int k = 0; k < 8; k++) begin
      send(new_buffer(), (k == 3) ? 65 : 64, 31, 3, 5, 1'b0, start + k * 10 * NS);
    end
    drain(10 * US);
    kept = 0;
    for (int k = 0; k < 6; k++) begin
      index = find_offer(buffers[k]);
      if (k == 1) begin
        if (index >= 0 || count_releases(buffers[k]) != 1)
          tb_error("frame one byte over the burst not discarded");
        continue;
      end
      if (index < 0) tb_error($sformatf("burst-long frame %0d not offered", k));
      else if (offers[index].eligibility != TIME_W'(start + kept * recovery))
        tb_error($sformatf(
                 "burst-long frame %0d eligible at %h, expected %h",
                 k,
                 offers[index].eligibility,
                 TIME_W'(start + kept * recovery)
                 ));
      kept++;
    end
    stream_read(30, pass, discard, config_value, bucket);
    if (pass != 5 || discard != 1)
      tb_error($sformatf("stream 30 pass %0d discard %0d", pass, discard));
    check_stream_counters(31);
  endtask

  // Both edges of the arrival window with local time held still
  task automatic test_arrival_window();
    longint unsigned frozen;
    longint unsigned arrivals[6];
    bit [31:0] data;
    bit error;

    sched_set(40, 0.1, 100000, 40);
    group_set(40, 268435455);
    qmap(2, 3, 0, queue_of(2, 3, 0));
    freeze_time(1'b1);
    frozen = now_ext;
    arrivals = '{
        frozen - (64'd1 << 40),
        frozen - (64'd1 << 40) - 1,
        frozen,
        frozen + 1,
        frozen - (64'd1 << 40) + 1,
        frozen - 1
    };
    foreach (arrivals[k]) send(new_buffer(), 100, 40, 3, 2, 1'b0, arrivals[k], 4);
    relay.wait_idle();
    wait_cycles(200);
    apb_read(REG_COUNT_ARRIVAL, data, error);
    if (data != 2) tb_error($sformatf("arrival count %0d, expected 2", data));
    freeze_time(1'b0);
    drain(0);
    check_stream_counters(40);
    check_global_counters();
  endtask

  // Rate rewritten, and the stream disabled and enabled, with frames queued
  task automatic test_rate_rewrite();
    int unsigned queue;
    longint unsigned gap;
    longint unsigned start;
    bit [47:0] last_before;
    bit [BUFFER_W-1:0] first_after;
    int index;

    set_sweep_interval(64);
    queue = queue_of(6, 2, 1);
    sched_set(50, 10.0, 2 * 8 * 1000, 50);
    group_set(50, 50000000);
    qmap(6, 2, 1, queue);
    gap   = port_frame_time(2, 1000);
    start = now_ext - 11 * gap;
    for (int k = 0; k < 10; k++) send(new_buffer(), 1000, 50, 2, 6, 1'b1, start + k * gap);

    // Commands wait until the frames ahead of them are certainly through the scheduler
    relay.wait_idle();
    wait_cycles(100);

    sched_set(50, 5.0, 2 * 8 * 1000, 50);
    first_after = new_buffer();
    send(first_after, 1000, 50, 2, 6, 1'b1, now_ext);
    for (int k = 1; k < 5; k++) send(new_buffer(), 1000, 50, 2, 6, 1'b1, now_ext);
    relay.wait_idle();
    wait_cycles(100);
    stream_op(50, STREAM_OP_DISABLE);
    stream_op(50, STREAM_OP_ENABLE);
    for (int k = 0; k < 5; k++) send(new_buffer(), 1000, 50, 2, 6, 1'b1, now_ext);
    drain(20 * US);

    // No refill: the first frame after the rewrite is not earlier than the last one before
    last_before = 0;
    foreach (offers[i])
      if (offers[i].stream == 50 && offers[i].buffer < first_after)
        last_before = offers[i].eligibility;
    index = find_offer(first_after);
    if (index < 0) tb_error("frame after the rewrite not offered");
    else if (!time_at_or_before(last_before, offers[index].eligibility))
      tb_error("rate rewrite refilled the bucket");
    check_stream_counters(50);
  endtask

  // Class 0 and class 1 heads of one port crossing together or one LSB apart
  task automatic test_class_priority();
    longint unsigned offsets  [5] = '{0, 1, -1, TIME_STEP, -TIME_STEP};
    longint unsigned recovery;
    longint unsigned start;
    recovery = 64'd512 * 8 * NS;
    sched_set(60, 8.0, 512, 60);
    sched_set(61, 8.0, 512, 61);
    group_set(60, 1000000);
    group_set(61, 1000000);
    qmap(2, 3, 1, queue_of(2, 3, 1));
    qmap(2, 3, 0, queue_of(2, 3, 0));
    foreach (offsets[k]) begin
      advance_time(0);
      wait_cycles(4000);
      start = now_ext - US;
      send(new_buffer(), 64, 60, 3, 2, 1'b1, start);
      send(new_buffer(), 64, 61, 3, 2, 1'b0, start + offsets[k]);
      send(new_buffer(), 64, 60, 3, 2, 1'b1, start);
      send(new_buffer(), 64, 61, 3, 2, 1'b0, start + offsets[k]);
      relay.wait_idle();
      wait_cycles(4000);
    end
    drain(0);
  endtask

  // Up to 16 heads of one port falling due in the same cycle, then one LSB apart
  task automatic test_heads_together();
    longint unsigned start;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        sched_set(200 + 2 * i + c, 8.0, 512, 64 + 2 * i + c);
        group_set(64 + 2 * i + c, 1000000);
        qmap(2, i, c, queue_of(2, i, c));
      end
    end
    for (int round = 0; round < 4; round++) begin
      set_ports_unlimited(round >= 2);
      start = now_ext - US;
      for (int pass = 0; pass < 2; pass++) begin
        for (int i = 0; i < NUM_PORTS; i++) begin
          for (int c = 0; c < NUM_CLASSES; c++) begin
            send(new_buffer(), 64, 200 + 2 * i + c, i, 2, c[0],
                 start + ((round % 2 == 1) ? 64'(2 * i + c) : 64'd0));
          end
        end
      end
      relay.wait_idle();
      wait_cycles(100);
      advance_time(0);
      drain(0);
      wait_cycles(2000);
    end
    set_ports_unlimited(1'b0);
  endtask

  // Reset in the middle of traffic, then an access in the first cycle after it
  task automatic test_reset_traffic();
    bit [31:0] data;
    bit error;
    bit [BUFFER_W-1:0] buffer;
    descriptor_t first;
    configure_all_keys(0.05, 100000, 1000000);
    set_ports(1'b1, 10);
    traffic_length = 64;
    start_traffic(TRAFFIC_LINE_RATE);
    wait_cycles(3000 + rng.below(500));
    traffic = TRAFFIC_OFF;
    relay.pending.delete();
    relay.wait_idle();

    buffer = new_buffer();
    first.buffer = buffer;
    first.length = 64;
    first.stream = 5;
    first.arrival = now_ext;
    reset_block(4 + rng.below(8), 1'b1, first);
    apb_read(REG_ID, data, error);
    if (last_ingress_cycle != reset_end_cycle) begin
      tb_error($sformatf(
               "descriptor taken in cycle %0d, first cycle after reset %0d",
               last_ingress_cycle,
               reset_end_cycle
               ));
    end
    if (data != ID_VALUE || error) tb_error("ID read right after reset");
    wait_cycles(100);
    if (count_releases(buffer) != 1) tb_error("frame of an unconfigured stream after reset");

    configure_all_keys(0.05, 100000, 1000000);
    start_traffic(TRAFFIC_LINE_RATE);
    wait_cycles(5000);
    traffic = TRAFFIC_OFF;
    drain(0);
    check_global_counters();
  endtask

  // Refused accesses and register rules
  task automatic test_apb_errors();
    bit [31:0] data;
    bit error;
    bit [31:0] pass;
    bit [31:0] discard;
    bit [31:0] config_value;
    bit [47:0] bucket;
    logic [31:0] read_data;

    // Unconfigured row right after reset
    stream_read(5, pass, discard, config_value, bucket);
    if (pass != 0 || discard != 0 || config_value != 0 || bucket != 0)
      tb_error("unconfigured stream does not read as zero");

    apb_read(REG_ID, data, error);
    if (data != ID_VALUE) tb_error("ID value");
    apb_read(REG_POOL_FREE, data, error);
    if (data != NUM_DESCRIPTORS) tb_error("POOL_FREE after reset");
    apb_read(REG_SWEEP_INTERVAL, data, error);
    if (data != SWEEP_INTERVAL_RESET) tb_error("SWEEP_INTERVAL after reset");

    apb.transfer(1'b1, REG_SWEEP_INTERVAL, 32'd77, 4'b0111, read_data, error);
    if (!error) tb_error("partial strobe accepted");
    expect_status(ERROR_STROBE, "partial strobe");
    apb_read(12'h0F0, data, error);
    if (!error || data != 0) tb_error("unmapped read");
    expect_status(ERROR_ADDRESS, "unmapped read");
    apb_read(12'h002, data, error);
    if (!error) tb_error("unaligned read accepted");
    expect_status(ERROR_ADDRESS, "unaligned read");
    apb_write(REG_POOL_FREE, 0, error);
    if (!error) tb_error("write to POOL_FREE accepted");
    expect_status(ERROR_ADDRESS, "read-only write");
    apb_write(REG_GROUP_MRT_BASE + 12'(4 * 3), 32'h1000_0000, error);
    if (!error) tb_error("mrt over 28 bits accepted");
    expect_status(ERROR_MRT_RANGE, "mrt range");
    sched_set(6, 0.0, 1000, 1, 1'b1, 1'b0);
    expect_status(ERROR_RATE_ZERO, "zero rate");
    sched_set(6, 64.0, 24'hFF_FFFF, 1, 1'b1, 1'b0);
    expect_status(ERROR_E2F_RANGE, "e2f range");
    stream_op(6, STREAM_OP_ENABLE, 1'b0);
    expect_status(ERROR_NOT_CONFIGURED, "enable of an unconfigured stream");
    sched_set(6, 1.0, 1000, 1);
    stream_op(6, STREAM_OP_DISABLE);
    stream_op(6, STREAM_OP_ENABLE);
    stream_read(6, pass, discard, config_value, bucket);
    if (config_value[CONFIG_CONFIGURED_BIT] != 1'b1) tb_error("configured bit after WRITE");

    // Qmap rules
    qmap(1, 2, 0, 20);
    qmap(1, 2, 0, 20);
    qmap(1, 3, 0, 20, 1'b0);
    expect_status(ERROR_QMAP_OWNED, "owned queue");
    qmap(1, 2, 0, 21);
    qmap(1, 3, 0, 20);
    qmap(1, 3, 0, 40, 1'b0);
    expect_status(ERROR_QMAP_PORT, "queue of another port");
    qmap_clear(1, 3, 0);
    qmap(1, 4, 1, 20);
    for (int q = 16; q < 24; q++) apb_read(REG_QUEUE_OWNER_BASE + 12'(4 * q), data, error);
    apb_read(REG_QMAP_BASE + 12'(4 * key_of(1, 2, 0)), data, error);
    apb_write(REG_CONTROL, 32'h2, error);
    apb_read(REG_CONTROL, data, error);
    apb_write(REG_CONTROL, 32'h1, error);
    expect_status(ERROR_NONE, "status after successful accesses");
  endtask

  // Further tests, one file per area
  `include "tests/nat_tests_shaping.svh"
  `include "tests/nat_tests_egress.svh"
  `include "tests/nat_tests_registers.svh"
  `include "tests/nat_tests_heads.svh"

  // Test selection and end. Each test runs in a process of its own, which the
  // coverage build turns into a coroutine of its own: one coroutine holding
  // every test takes the C++ compiler many minutes.
  // verilog_format: off
  task automatic run_selected();
    case (test_name)
      "example": fork test_example(); join
      "copies": fork test_copies(); join
      "random": fork test_random(); join
      "line_rate": fork test_line_rate(); join
      "dr1_single_queue": fork test_dr1_single_queue(); join
      "dr2_backlog": fork test_dr2_backlog(); join
      "dr7_release_all": fork test_dr7_release_all(); join
      "wrap": fork test_wrap(); join
      "back_to_back": fork test_back_to_back(); join
      "residence_boundary": fork test_residence_boundary(); join
      "burst_boundary": fork test_burst_boundary(); join
      "arrival_window": fork test_arrival_window(); join
      "rate_rewrite": fork test_rate_rewrite(); join
      "class_priority": fork test_class_priority(); join
      "heads_together": fork test_heads_together(); join
      "reset_traffic": fork test_reset_traffic(); join
      "apb_errors": fork test_apb_errors(); join
      default: begin
        bit found;
        run_shaping_test(test_name, found);
        if (!found) run_egress_test(test_name, found);
        if (!found) run_register_test(test_name, found);
        if (!found) run_heads_test(test_name, found);
        if (!found) tb_error($sformatf("unknown test %s", test_name));
      end
    endcase
  endtask
  // verilog_format: on

  function automatic longint unsigned watchdog_budget();
    case (test_name)
      "random": return 3_000_000;
      "line_rate": return 1_000_000;
      "dr1_single_queue": return 600_000;
      "wrap": return 600_000;
      default: begin
        longint unsigned budget;
        budget = shaping_budget(test_name);
        if (budget == 0) budget = egress_budget(test_name);
        if (budget == 0) budget = register_budget(test_name);
        if (budget == 0) budget = heads_budget(test_name);
        return (budget != 0) ? budget : 400_000;
      end
    endcase
  endfunction

  task automatic end_test(bit timed_out);
    int unsigned model_errors;
    if (!timed_out) begin
      wait_cycles(50);
      model_errors = model.final_check();
      if (model.errors > model_errors) model_errors = model.errors;
      if (model.release_delay_samples() != 0) begin
        $display("METRIC release_delay_max %0d cycles target <= 6", model.release_delay_maximum());
      end
    end
    end_run(test_name, timed_out, model_errors, tb_errors,
            checker_0.failures + apb.failures);
  endtask

  initial begin
    longint unsigned budget;
    longint unsigned start_time;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "example";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("RATE_LOG=%s", rate_log));
    trace = $test$plusargs("TRACE");
    rng.set_seed(seed);
    apb.rng.set_seed(seed + 1);
    relay.rng.set_seed(seed + 2);
    release_sink.rng.set_seed(seed + 3);
    port[0].bfm.rng.set_seed(seed + 10);
    port[1].bfm.rng.set_seed(seed + 11);
    port[2].bfm.rng.set_seed(seed + 12);
    port[3].bfm.rng.set_seed(seed + 13);
    port[4].bfm.rng.set_seed(seed + 14);
    port[5].bfm.rng.set_seed(seed + 15);
    port[6].bfm.rng.set_seed(seed + 16);
    port[7].bfm.rng.set_seed(seed + 17);

    // Local time starts anywhere, and well before the wrap in the wrap test
    start_time = rng.next64() & ((64'd1 << TIME_W) - 1);
    if (test_name == "wrap") start_time = (64'd1 << TIME_W) - 3 * SECOND / 2;
    if (start_time < (64'd1 << 41)) start_time += 64'd1 << 41;
    now_ext = start_time;

    budget  = watchdog_budget();
    void'($value$plusargs("WATCHDOG=%d", budget));
    $display("INFO test %s seed %0d", test_name, seed);
    reset_block();
    fork
      begin
        run_selected();
        end_test(1'b0);
      end
      begin
        repeat (budget) @(posedge clk);
        end_test(1'b1);
      end
    join_none
  end

endmodule
