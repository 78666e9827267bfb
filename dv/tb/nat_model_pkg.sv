// Reference model and scoreboard of Nantahala-ATS
// Several small classes share this package, so the file name matches none of them.
// Lint reports class members reached only through handles as unused.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
package nat_model_pkg;
  import nat_pkg::*;

  localparam longint ArrivalSpan = 64'sd1 << 40;
  localparam longint E2fLimit = 64'sd1 << 45;
  localparam longint ReleaseBound = 6;
  localparam longint PriorityLag = 4;
  localparam longint LongAgo = -(64'sd1 << 40);

  // One frame copy held in a queue
  class nat_model_frame;
    bit [BUFFER_W-1:0] buffer;
    bit [LENGTH_W-1:0] length;
    int unsigned stream;
    int unsigned queue_index;
    longint arrival;
    longint eligibility;
    int unsigned generation;
    int unsigned charge;
    bit installed;
    longint install_cycle;
    bit due;
    longint due_cycle;
    bit covered;
  endclass

  // One row of the stream table
  class nat_model_stream;
    bit configured;
    bit enable;
    int unsigned group;
    longint unsigned ns_per_bit;
    int unsigned burst;
    longint e2f;
    longint bucket;
    bit bucket_exact;
    longint charge_cycle;
    counter_t pass_count = '0;
    counter_t discard_count = '0;
    int unsigned generation;
    int unsigned charges;
    longint last_ingress_cycle = LongAgo;
    string requested = "-";
  endclass

  typedef nat_model_frame frame_queue_t[$];

  class nat_model;

    // Sizes
    int unsigned num_ports;
    int unsigned queues_per_port;
    int unsigned num_queues;
    int unsigned num_streams;
    int unsigned num_groups;
    int unsigned num_descriptors;
    int unsigned port_width;
    int unsigned num_keys;

    // Timing allowances, in cycles. A frame is taken to reach its lookup and
    // bucket update within settle_cycles of its transfer unless the release
    // path is stuck. A credit is taken to return within credit_return_cycles
    // of the transfer that frees it.
    longint settle_cycles = 64;
    longint credit_return_cycles;
    longint occupancy_cycles;

    // Tests that end with frames still queued clear this
    bit expect_drained = 1;

    int unsigned errors;
    int unsigned max_printed = 100;

    // Stream, group and queue tables
    nat_model_stream streams[];
    bit group_valid[];
    longint group_time[];
    int unsigned group_mrt[];
    longint group_last_ingress[];
    bit qmap_valid[];
    int unsigned qmap_queue[];
    bit qmap_written[];
    longint key_last_ingress[];
    bit owner_valid[];
    int unsigned owner_key[];
    frame_queue_t queues[];
    bit class_changed[];
    bit queue_class_held[];
    longint last_transfer_of_queue[];
    int unsigned generation_count[];
    int unsigned charge_count[];

    // Global counters
    counter_t unconfigured_count;
    counter_t unmapped_count;
    counter_t arrival_count;
    counter_t pool_count;

    // Registers
    bit [31:0] control_value;
    bit [7:0] last_error;
    bit [31:0] sweep_interval;
    longint sweep_stopped_cycle;
    bit sweep_stopped;
    bit [31:0] command_value;
    bit [31:0] staging_rate_low;
    bit [31:0] staging_rate_high;
    bit [31:0] staging_burst;
    bit [31:0] staging_config;
    bit [31:0] result_e2f_low;
    bit [31:0] result_e2f_high;
    bit [31:0] result_bucket_low;
    bit [31:0] result_bucket_high;
    bit [31:0] result_pass;
    bit [31:0] result_discard;
    bit result_bucket_known;
    bit result_counters_known;

    // Copy chain of the previous descriptor
    bit previous_valid;
    int unsigned previous_stream;
    bit [BUFFER_W-1:0] previous_buffer;
    longint previous_arrival;
    bit chain_resolved;
    bit chain_keep;
    longint chain_eligibility;
    int unsigned chain_charge;

    // Descriptor credits
    int unsigned queued_total;
    longint transfer_cycles[$];
    longint pool_zero_cycles[$];

    // Releases still expected, by buffer pointer
    int unsigned expected_release[bit [BUFFER_W-1:0]];
    int unsigned releases_outstanding;
    longint release_progress_cycle;

    // Cycle bookkeeping
    longint current_cycle;
    bit cycle_started;
    bit order_reported;
    longint time_history[longint];
    bit time_known;
    longint time_now;
    longint last_ingress_cycle = LongAgo;
    bit ready_now[];
    bit transfer_port_now[];
    bit transfer_class_now[];
    bit valid_class1_now[];
    longint last_transfer_of_offer[];
    bit active_heads[int unsigned];

    // Offer samples of the current cycle
    bit sample_valid[];
    bit [BUFFER_W-1:0] sample_buffer[];
    bit [LENGTH_W-1:0] sample_length[];
    int unsigned sample_stream[];
    bit [TIME_W-1:0] sample_eligibility[];

    // Release bound statistics
    int unsigned delay_maximum;
    int unsigned delay_samples;

    // Rate checker log
    int log_file;

    // Streams that a test checks on its own, each with its own group and egress port. Their
    // frames are only counted here: each must be offered on its port or released exactly once.
    bit external_stream[int unsigned];
    bit external_group[int unsigned];
    bit external_port[int unsigned];
    int unsigned external_buffer[bit [BUFFER_W-1:0]];
    int unsigned external_outstanding;
    bit external_seen;

    // A qmap write that meets frames of its key still in flight may send them to either queue.
    // With open_remap set the test reads both occupancies once the block is quiet and calls
    // resolve_remap, which moves the frames that used the new entry to the new queue.
    bit open_remap;
    bit remap_pending;
    int unsigned remap_old_queue;
    int unsigned remap_new_queue;
    bit remap_install_seen;
    longint remap_install_cycle;
    longint early_install[int unsigned];

    function new(int unsigned port_count, int unsigned queue_count_per_port,
                 int unsigned stream_count, int unsigned group_count,
                 int unsigned descriptor_count);
      num_ports = port_count;
      queues_per_port = queue_count_per_port;
      num_queues = port_count * queue_count_per_port;
      num_streams = stream_count;
      num_groups = group_count;
      num_descriptors = descriptor_count;
      port_width = width_of(num_ports);
      num_keys = 1 << (2 * port_width + 1);
      occupancy_cycles = longint'(num_queues) + 8;
      credit_return_cycles = longint'(num_queues) + 16;
      generation_count = new[num_streams];
      charge_count = new[num_streams];
      reset();
    endfunction

    // Block reset: tables, queues and registers to their reset values. Frames in
    // flight are dropped without a release. Generations and charges keep counting
    // so that the rate log never mixes two configurations.
    function void reset();
      streams = new[num_streams];
      foreach (streams[s]) begin
        streams[s] = new();
        streams[s].generation = generation_count[s];
      end
      group_valid = new[num_groups];
      group_time = new[num_groups];
      group_mrt = new[num_groups];
      group_last_ingress = new[num_groups];
      foreach (group_last_ingress[g]) group_last_ingress[g] = LongAgo;
      qmap_valid = new[num_keys];
      qmap_queue = new[num_keys];
      qmap_written = new[num_keys];
      key_last_ingress = new[num_keys];
      foreach (key_last_ingress[k]) key_last_ingress[k] = LongAgo;
      owner_valid = new[num_queues];
      owner_key = new[num_queues];
      queues = new[num_queues];
      class_changed = new[num_queues];
      queue_class_held = new[num_queues];
      last_transfer_of_queue = new[num_queues];
      foreach (last_transfer_of_queue[q]) last_transfer_of_queue[q] = LongAgo;
      ready_now = new[2 * num_ports];
      transfer_port_now = new[num_ports];
      transfer_class_now = new[2 * num_ports];
      valid_class1_now = new[num_ports];
      last_transfer_of_offer = new[2 * num_ports];
      foreach (last_transfer_of_offer[i]) last_transfer_of_offer[i] = LongAgo;
      sample_valid = new[2 * num_ports];
      sample_buffer = new[2 * num_ports];
      sample_length = new[2 * num_ports];
      sample_stream = new[2 * num_ports];
      sample_eligibility = new[2 * num_ports];
      active_heads.delete();

      unconfigured_count = '0;
      unmapped_count = '0;
      arrival_count = '0;
      pool_count = '0;

      control_value = 32'(1) << CONTROL_GATE_ENABLE_BIT;
      last_error = ERROR_NONE;
      sweep_interval = 32'(SWEEP_INTERVAL_RESET);
      sweep_stopped = 0;
      command_value = '0;
      staging_rate_low = '0;
      staging_rate_high = '0;
      staging_burst = '0;
      staging_config = '0;
      result_e2f_low = '0;
      result_e2f_high = '0;
      result_bucket_low = '0;
      result_bucket_high = '0;
      result_pass = '0;
      result_discard = '0;
      result_bucket_known = 1;
      result_counters_known = 1;

      previous_valid = 0;
      chain_resolved = 0;
      queued_total = 0;
      transfer_cycles.delete();
      pool_zero_cycles.delete();
      expected_release.delete();
      releases_outstanding = 0;
      release_progress_cycle = current_cycle;
      last_ingress_cycle = LongAgo;
    endfunction

    // Error reporting
    function void fail(string message);
      errors++;
      if (errors <= max_printed) $display("MODEL ERROR: %s", message);
      if (errors == max_printed + 1) $display("MODEL ERROR: further errors are counted only");
    endfunction

    // Helpers
    function int unsigned key_of(int unsigned egress_port, int unsigned ingress_port, bit cls);
      return (egress_port << (port_width + 1)) | (ingress_port << 1) | int'(cls);
    endfunction

    // A queue keeps the class of its last owner until another key takes it
    function bit queue_class(int unsigned queue_index);
      return queue_class_held[queue_index];
    endfunction

    function longint recovery_duration(longint unsigned ns_per_bit, bit [LENGTH_W-1:0] length);
      longint unsigned product;
      product = 64'(length) * 64'd8 * ns_per_bit;
      return longint'((product + 64'd255) >> 8);
    endfunction

    function longint time_at(longint cycle);
      if (time_history.exists(cycle)) return time_history[cycle];
      return time_now;
    endfunction

    function string frame_name(nat_model_frame frame);
      return $sformatf(
          "stream %0d buffer 0x%0h length %0d queue %0d E 0x%0h",
          frame.stream,
          frame.buffer,
          frame.length,
          frame.queue_index,
          frame.eligibility[47:0]
      );
    endfunction

    function bit priority_suspended(int unsigned port);
      for (int unsigned q = port * queues_per_port; q < (port + 1) * queues_per_port; q++) begin
        if (class_changed[q]) return 1;
      end
      return 0;
    endfunction

    // Frames may still be on their way to the bucket update
    function bit release_path_stuck();
      return releases_outstanding > 0 && current_cycle - release_progress_cycle > settle_cycles;
    endfunction

    function bit traffic_settled();
      return current_cycle - last_ingress_cycle > settle_cycles && !release_path_stuck();
    endfunction

    function bit stream_settled(int unsigned stream);
      return current_cycle - streams[stream].last_ingress_cycle > settle_cycles &&
          !release_path_stuck();
    endfunction

    // Cycle advance: close the previous cycle before taking events of a new one
    function void advance(longint cycle);
      if (!cycle_started) begin
        cycle_started = 1;
        current_cycle = cycle;
        release_progress_cycle = cycle;
        return;
      end
      if (cycle < current_cycle) begin
        if (!order_reported) begin
          order_reported = 1;
          fail($sformatf("event of cycle %0d reported after cycle %0d", cycle, current_cycle));
        end
        return;
      end
      while (current_cycle < cycle) begin
        close_cycle(current_cycle);
        current_cycle++;
      end
    endfunction

    // A head is due from the later of its install and its crossing
    function void make_due(nat_model_frame head, longint cycle);
      int unsigned port;
      head.due = 1;
      head.due_cycle = (head.install_cycle > cycle) ? head.install_cycle : cycle;
      port = head.queue_index / queues_per_port;
      head.covered = ready_now[2*port] && ready_now[2*port+1] && !transfer_port_now[port];
    endfunction

    // End of a cycle: offer samples, crossings and the release bound
    function void close_cycle(longint cycle);
      longint now;
      longint previous;
      int unsigned port;
      bit cls;
      bit matched;
      nat_model_frame head;

      now = time_at(cycle);
      previous = time_at(cycle - 1);

      // Offer samples
      foreach (sample_valid[i]) begin
        if (!sample_valid[i]) continue;
        port = i / 2;
        cls  = bit'(i % 2);
        if (external_port.exists(port)) continue;
        if (remap_pending && port == remap_new_queue / queues_per_port) continue;
        if (last_transfer_of_offer[i] == cycle - 1) begin
          fail($sformatf("offer %0d valid in cycle %0d, right after a transfer", i, cycle));
        end
        if (last_transfer_of_offer[i] == cycle) continue;
        matched = 0;
        for (int unsigned q = port * queues_per_port; q < (port + 1) * queues_per_port; q++) begin
          if (active_heads.exists(q) && queue_class(q) == cls) begin
            head = queues[q][0];
            if (head.buffer == sample_buffer[i] && head.length == sample_length[i] &&
                head.stream == sample_stream[i] &&
                head.eligibility[47:0] == sample_eligibility[i]) begin
              matched = 1;
              if (head.eligibility > previous) begin
                fail($sformatf(
                     "%s offered in cycle %0d before local time reached it", frame_name(head), cycle
                     ));
              end
            end
          end
        end
        if (!matched) begin
          fail($sformatf(
               "offer %0d in cycle %0d shows buffer 0x%0h stream %0d E 0x%0h, not a head",
               i,
               cycle,
               sample_buffer[i],
               sample_stream[i],
               sample_eligibility[i]
               ));
        end
      end

      // Crossings and the release bound
      foreach (active_heads[q]) begin
        head = queues[q][0];
        port = q / queues_per_port;
        if (!head.due && head.eligibility <= now) make_due(head, cycle);
        if (!head.due || !head.covered) continue;
        if (!ready_now[2*port] || !ready_now[2*port+1] || transfer_port_now[port]) begin
          head.covered = 0;
        end else if (cycle >= head.due_cycle + ReleaseBound) begin
          head.covered = 0;
          fail($sformatf(
               "%s not offered by cycle %0d, 6 cycles after it fell due", frame_name(head), cycle));
        end
      end

      foreach (ready_now[i]) begin
        ready_now[i] = 0;
        transfer_class_now[i] = 0;
        sample_valid[i] = 0;
      end
      foreach (transfer_port_now[p]) begin
        transfer_port_now[p] = 0;
        valid_class1_now[p]  = 0;
      end
      if (time_history.exists(cycle - 16)) time_history.delete(cycle - 16);
      while (transfer_cycles.size() > 0 && transfer_cycles[0] + credit_return_cycles < cycle) begin
        void'(transfer_cycles.pop_front());
      end
      while (pool_zero_cycles.size() > 0 && pool_zero_cycles[0] + settle_cycles < cycle) begin
        void'(pool_zero_cycles.pop_front());
      end
    endfunction

    // Per-cycle samples from the bench
    function void local_time_sample(longint unsigned now_ext, longint unsigned cycle);
      advance(longint'(cycle));
      time_now = longint'(now_ext);
      time_known = 1;
      time_history[longint'(cycle)] = time_now;
    endfunction

    function void port_ready(int unsigned offer_index, bit ready, longint unsigned cycle);
      advance(longint'(cycle));
      if (offer_index < 2 * num_ports) ready_now[offer_index] = ready;
    endfunction

    // Optional, every cycle and offer: valid and payload, for the priority rule
    // on offer_valid and for the check that nothing is shown early
    function void offer_sample(int unsigned offer_index, bit valid, bit [15:0] buffer,
                               bit [13:0] length, int unsigned stream, bit [47:0] eligibility_time,
                               longint unsigned cycle);
      advance(longint'(cycle));
      if (offer_index >= 2 * num_ports) return;
      sample_valid[offer_index] = valid;
      sample_buffer[offer_index] = buffer;
      sample_length[offer_index] = length;
      sample_stream[offer_index] = stream;
      sample_eligibility[offer_index] = eligibility_time;

      // Nothing is shown before the previous cycle's local time reached it, in extended time
      if (valid) begin
        longint previous;
        int unsigned port;
        previous = time_history.exists(current_cycle - 1) ? time_history[current_cycle-1] :
            time_now;
        port = offer_index / 2;
        for (int q = port * queues_per_port; q < (port + 1) * queues_per_port; q++) begin
          if (queues[q].size() > 0 && queues[q][0].buffer == buffer &&
              queues[q][0].stream == stream && queues[q][0].eligibility[47:0] == eligibility_time &&
              queues[q][0].eligibility > previous) begin
            fail($sformatf(
                 "%s shown on offer %0d in cycle %0d, before local time 0x%0h reached it",
                 frame_name(queues[q][0]),
                 offer_index,
                 current_cycle,
                 previous[47:0]
                 ));
          end
        end
      end

      if (valid && offer_index % 2 == 1) begin
        valid_class1_now[offer_index/2] = 1;
        if (transfer_class_now[offer_index-1] && !priority_suspended(offer_index / 2)) begin
          fail($sformatf(
               "class 0 transfer on port %0d in cycle %0d while class 1 is offered",
               offer_index / 2,
               current_cycle
               ));
        end
      end
    endfunction

    function void head_install(int unsigned queue_index, longint unsigned cycle);
      nat_model_frame head;
      advance(longint'(cycle));
      if (queue_index >= num_queues) begin
        fail($sformatf("head install on queue %0d out of range", queue_index));
        return;
      end
      if (external_port.exists(queue_index / queues_per_port)) return;
      if (remap_pending && queue_index == remap_new_queue && queues[queue_index].size() == 0 &&
          !remap_install_seen) begin
        remap_install_seen  = 1;
        remap_install_cycle = longint'(cycle);
        return;
      end

      // The new queue can be installed in the cycle the write completes, before the bench
      // reports the write
      if (open_remap && !remap_pending && queues[queue_index].size() == 0) begin
        early_install[queue_index] = longint'(cycle);
        return;
      end
      if (queues[queue_index].size() == 0) begin
        fail($sformatf("head install on queue %0d, which the model holds empty", queue_index));
        return;
      end
      head = queues[queue_index][0];
      if (head.installed) begin
        fail($sformatf(
             "second head install on queue %0d while %s waits", queue_index, frame_name(head)));
        return;
      end
      head.installed = 1;
      head.install_cycle = longint'(cycle);
      active_heads[queue_index] = 1;
    endfunction

    // Descriptor credit for one kept frame
    function bit take_credit();
      longint recent;
      longint upper;
      recent = 0;
      foreach (transfer_cycles[i]) begin
        if (transfer_cycles[i] + credit_return_cycles >= current_cycle) recent++;
      end
      upper = longint'(num_descriptors) - longint'(queued_total);
      if (upper - recent > 0) return 1;
      if (upper > 0) begin
        fail($sformatf(
             "credit in cycle %0d depends on return timing (%0d free, %0d returning)",
             current_cycle,
             upper - recent,
             recent
             ));
        return 1;
      end
      pool_zero_cycles.push_back(current_cycle);
      return 0;
    endfunction

    function void expect_release(bit [BUFFER_W-1:0] buffer);
      if (releases_outstanding == 0) release_progress_cycle = current_cycle;
      if (expected_release.exists(buffer)) expected_release[buffer]++;
      else expected_release[buffer] = 1;
      releases_outstanding++;
    endfunction

    function void enqueue(nat_model_stream row, bit [BUFFER_W-1:0] buffer,
                          bit [LENGTH_W-1:0] length, int unsigned stream, int unsigned queue_index,
                          longint arrival, longint eligibility, int unsigned charge);
      nat_model_frame frame;
      frame = new();
      frame.buffer = buffer;
      frame.length = length;
      frame.stream = stream;
      frame.queue_index = queue_index;
      frame.arrival = arrival;
      frame.eligibility = eligibility;
      frame.generation = row.generation;
      frame.charge = charge;
      queues[queue_index].push_back(frame);
      queued_total++;
    endfunction

    // Accepted ingress descriptor
    function void ingress(bit [15:0] buffer, bit [13:0] length, int unsigned stream,
                          int unsigned ingress_port, int unsigned egress_port, bit cls,
                          longint unsigned arrival_ext, longint unsigned now_ext,
                          longint unsigned cycle);
      nat_model_stream row;
      int unsigned key;
      int unsigned queue_index;
      longint arrival;
      longint now;
      longint duration;
      longint start;
      longint finish;
      longint eligibility;
      longint deadline;
      bit copy;

      advance(longint'(cycle));
      arrival = longint'(arrival_ext);
      now = longint'(now_ext);
      last_ingress_cycle = current_cycle;

      // Copy chain
      copy = previous_valid && stream == previous_stream && buffer == previous_buffer &&
          arrival == previous_arrival;
      if (!copy) chain_resolved = 0;
      previous_valid   = 1;
      previous_stream  = stream;
      previous_buffer  = buffer;
      previous_arrival = arrival;

      // Frames of a stream the test checks itself
      if (external_stream.exists(stream)) begin
        if (external_buffer.exists(buffer)) external_buffer[buffer]++;
        else external_buffer[buffer] = 1;
        external_outstanding++;
        external_seen = 1;
        return;
      end

      // Check 1: stream
      if (stream >= num_streams) begin
        unconfigured_count++;
        expect_release(buffer);
        return;
      end
      row = streams[stream];
      row.last_ingress_cycle = current_cycle;
      if (row.configured) group_last_ingress[row.group] = current_cycle;
      if (!row.configured || !row.enable) begin
        unconfigured_count++;
        expect_release(buffer);
        return;
      end

      // Check 2: queue map
      key = key_of(egress_port, ingress_port, cls);
      if (egress_port >= num_ports || ingress_port >= num_ports || key >= num_keys ||
          !qmap_valid[key]) begin
        unmapped_count++;
        expect_release(buffer);
        return;
      end
      key_last_ingress[key] = current_cycle;
      queue_index = qmap_queue[key];

      // Check 3: arrival window
      if (arrival < now - ArrivalSpan || arrival > now) begin
        arrival_count++;
        expect_release(buffer);
        return;
      end

      // Copy of a frame already decided
      if (copy && chain_resolved) begin
        if (!chain_keep) begin
          row.discard_count++;
          expect_release(buffer);
        end else if (!take_credit()) begin
          pool_count++;
          row.discard_count++;
          expect_release(buffer);
        end else begin
          row.pass_count++;
          enqueue(row, buffer, length, stream, queue_index, arrival, chain_eligibility,
                  chain_charge);
        end
        return;
      end

      // Check 4: burst
      if (8 * int'(length) > row.burst) begin
        row.discard_count++;
        chain_resolved = 1;
        chain_keep = 0;
        expect_release(buffer);
        return;
      end

      // Eligibility time
      duration = recovery_duration(row.ns_per_bit, length);
      start = row.bucket + duration;
      finish = row.bucket + row.e2f;
      eligibility = (arrival > start) ? arrival : start;
      if (group_valid[row.group] && group_time[row.group] > eligibility) begin
        eligibility = group_time[row.group];
      end

      // Check 5: residence
      deadline = arrival + (longint'(group_mrt[row.group]) << TIME_FRAC_W);
      if (eligibility > deadline) begin
        row.discard_count++;
        chain_resolved = 1;
        chain_keep = 0;
        expect_release(buffer);
        return;
      end

      // Check 6: descriptor credit
      if (!take_credit()) begin
        pool_count++;
        row.discard_count++;
        expect_release(buffer);
        return;
      end

      // Charge bucket and group
      group_valid[row.group] = 1;
      group_time[row.group]  = eligibility;
      if (eligibility < finish) row.bucket = start;
      else if (8 * int'(length) == row.burst) row.bucket = eligibility;
      else row.bucket = eligibility - row.e2f + duration;
      row.bucket_exact = 1;
      row.charge_cycle = current_cycle;
      row.pass_count++;
      charge_count[stream]++;
      row.charges = charge_count[stream];
      chain_resolved = 1;
      chain_keep = 1;
      chain_eligibility = eligibility;
      chain_charge = row.charges;
      enqueue(row, buffer, length, stream, queue_index, arrival, eligibility, row.charges);
    endfunction

    // Offer transfer
    function void offer(int unsigned port, bit cls, bit [15:0] buffer, bit [13:0] length,
                        int unsigned stream, bit [47:0] eligibility_time, longint unsigned now_ext,
                        longint unsigned cycle);
      int found_queue;
      int found_index;
      nat_model_frame frame;
      longint offered;
      longint previous;
      int unsigned other_offer;

      advance(longint'(cycle));
      if (port >= num_ports) begin
        fail($sformatf("offer on port %0d out of range", port));
        return;
      end
      if (external_port.exists(port)) begin
        if (!external_buffer.exists(buffer)) begin
          fail($sformatf(
               "port %0d transferred buffer 0x%0h, not a frame of its streams", port, buffer));
          return;
        end
        external_buffer[buffer]--;
        if (external_buffer[buffer] == 0) external_buffer.delete(buffer);
        external_outstanding--;
        transfer_cycles.push_back(current_cycle);
        return;
      end

      // Head of a queue of this port and class, exact payload first
      found_queue = -1;
      found_index = -1;
      for (int q = port * queues_per_port; q < (port + 1) * queues_per_port; q++) begin
        if (queues[q].size() > 0 && queue_class(q) == cls) begin
          frame = queues[q][0];
          if (frame.buffer == buffer && frame.length == length && frame.stream == stream) begin
            if (frame.eligibility[47:0] == eligibility_time) begin
              found_queue = q;
              found_index = 0;
              break;
            end else if (found_queue < 0) begin
              found_queue = q;
              found_index = 0;
            end
          end
        end
      end

      // Anywhere else on the port
      if (found_queue < 0) begin
        for (int q = port * queues_per_port; q < (port + 1) * queues_per_port; q++) begin
          for (int i = 0; i < queues[q].size(); i++) begin
            frame = queues[q][i];
            if (found_queue < 0 && frame.buffer == buffer && frame.length == length &&
                frame.stream == stream) begin
              found_queue = q;
              found_index = i;
            end
          end
        end
        if (found_queue < 0) begin
          fail($sformatf(
               "port %0d class %0d transferred unknown stream %0d buffer 0x%0h length %0d E 0x%0h",
               port,
               cls,
               stream,
               buffer,
               length,
               eligibility_time
               ));
          return;
        end
        frame = queues[found_queue][found_index];
        if (found_index != 0) begin
          fail($sformatf(
               "%s transferred out of FIFO order (position %0d)", frame_name(frame), found_index));
        end else begin
          fail($sformatf(
               "%s transferred on class %0d, its queue has class %0d",
               frame_name(
                   frame
               ),
               cls,
               queue_class(
                   found_queue
               )
               ));
        end
      end
      frame = queues[found_queue][found_index];

      // Eligibility time, bit for bit
      if (frame.eligibility[47:0] != eligibility_time) begin
        fail($sformatf(
             "%s transferred with eligibility time 0x%0h", frame_name(frame), eligibility_time));
      end
      offered = frame.eligibility + longint'($signed(eligibility_time - frame.eligibility[47:0]));

      // Never early
      if (found_index == 0 && !frame.installed) begin
        fail($sformatf("%s transferred before its head install", frame_name(frame)));
      end
      previous = time_history.exists(current_cycle - 1) ? time_history[current_cycle-1] :
          longint'(now_ext);
      if (offered > previous) begin
        fail($sformatf(
             "%s transferred in cycle %0d, before local time 0x%0h reached it",
             frame_name(
                 frame
             ),
             current_cycle,
             previous[47:0]
             ));
      end

      // Strict priority
      if (!priority_suspended(port)) begin
        other_offer = cls ? 2 * port : 2 * port + 1;
        if (transfer_class_now[other_offer] || (!cls && valid_class1_now[port])) begin
          fail($sformatf(
               "port %0d transferred class 0 in cycle %0d while class 1 was offered",
               port,
               current_cycle
               ));
        end
        if (!cls) begin
          for (int q = port * queues_per_port; q < (port + 1) * queues_per_port; q++) begin
            if (active_heads.exists(
                    q
                ) && queue_class(
                    q
                ) && queues[q][0].install_cycle < current_cycle - PriorityLag &&
                    queues[q][0].eligibility <= time_at(
                    current_cycle - PriorityLag
                )) begin
              fail($sformatf(
                   "class 0 %s transferred while class 1 %s was due",
                   frame_name(
                       frame
                   ),
                   frame_name(
                       queues[q][0]
                   )
                   ));
            end
          end
        end
      end

      // Release bound statistics
      if (found_index == 0 && frame.installed) begin
        if (!frame.due && time_known && frame.eligibility <= time_now) begin
          make_due(frame, current_cycle);
        end
        if (frame.due && frame.covered && !transfer_port_now[port]) begin
          delay_samples++;
          if (current_cycle - frame.due_cycle > longint'(delay_maximum)) begin
            delay_maximum = int'(current_cycle - frame.due_cycle);
          end
        end
      end

      // Remove from the queue
      queues[found_queue].delete(found_index);
      queued_total--;
      if (found_index == 0) active_heads.delete(found_queue);
      if (queues[found_queue].size() == 0) class_changed[found_queue] = 0;
      transfer_port_now[port] = 1;
      transfer_class_now[2*port+cls] = 1;
      last_transfer_of_offer[2*port+cls] = current_cycle;
      last_transfer_of_queue[found_queue] = current_cycle;
      transfer_cycles.push_back(current_cycle);
      if (pool_zero_cycles.size() > 0) begin
        fail($sformatf(
             "transfer in cycle %0d just after a pool discard, so credit is not predictable",
             current_cycle
             ));
        pool_zero_cycles.delete();
      end

      if (log_file != 0) begin
        $fdisplay(log_file, "frame %0d %0d %0d %0d %0d %0d", frame.stream, frame.generation,
                  frame.charge, frame.length, frame.arrival, offered);
      end
    endfunction

    // Release transfer
    function void release_seen(bit [15:0] buffer, longint unsigned cycle);
      advance(longint'(cycle));
      release_progress_cycle = current_cycle;
      if (!expected_release.exists(buffer) && external_buffer.exists(buffer)) begin
        external_buffer[buffer]--;
        if (external_buffer[buffer] == 0) external_buffer.delete(buffer);
        external_outstanding--;
        return;
      end
      if (!expected_release.exists(buffer)) begin
        fail($sformatf("release of buffer 0x%0h that the model did not discard", buffer));
        return;
      end
      expected_release[buffer]--;
      releases_outstanding--;
      if (expected_release[buffer] == 0) expected_release.delete(buffer);
    endfunction

    // End of test
    function int unsigned final_check();
      if (cycle_started) begin
        close_cycle(current_cycle);
        current_cycle++;
      end
      if (external_outstanding != 0) begin
        fail($sformatf(
             "%0d frames of test-checked streams neither offered nor released", external_outstanding
             ));
      end
      if (remap_pending) fail("qmap write with frames in flight never resolved");
      foreach (early_install[q])
      fail($sformatf("head install on queue %0d, which the model holds empty", q));
      foreach (expected_release[buffer]) begin
        fail($sformatf(
             "buffer 0x%0h discarded but not released (%0d missing)",
             buffer,
             expected_release[buffer]
             ));
      end
      if (expect_drained) begin
        foreach (queues[q]) begin
          for (int i = 0; i < queues[q].size(); i++) begin
            fail($sformatf("%s never transferred", frame_name(queues[q][i])));
          end
        end
      end
      if (log_file != 0) begin
        $fclose(log_file);
        log_file = 0;
      end
      return errors;
    endfunction

    // Predicted counters
    function counter_t expected_pass(int unsigned stream);
      return (stream < num_streams) ? streams[stream].pass_count : '0;
    endfunction

    function counter_t expected_discard(int unsigned stream);
      return (stream < num_streams) ? streams[stream].discard_count : '0;
    endfunction

    function counter_t expected_unconfigured();
      return unconfigured_count;
    endfunction

    function counter_t expected_unmapped();
      return unmapped_count;
    endfunction

    function counter_t expected_arrival();
      return arrival_count;
    endfunction

    function counter_t expected_pool();
      return pool_count;
    endfunction

    function int unsigned expected_occupancy(int unsigned queue_index);
      return (queue_index < num_queues) ? queues[queue_index].size() : 0;
    endfunction

    // Worst release delay over heads covered by the bound, for the METRIC line
    function int unsigned release_delay_maximum();
      return delay_maximum;
    endfunction

    function int unsigned release_delay_samples();
      return delay_samples;
    endfunction

    // Rate checker log
    function void open_log(string path);
      log_file = $fopen(path, "w");
      if (log_file == 0) fail($sformatf("cannot open rate log %s", path));
      else $fdisplay(log_file, "# nat rate log 1");
    endfunction

    // Requested ns per bit as a decimal string ("500.0"), for the current and later WRITEs
    function void set_requested_rate(int unsigned stream, string ns_per_bit);
      if (stream >= num_streams) return;
      streams[stream].requested = ns_per_bit;
      if (log_file != 0 && streams[stream].configured) begin
        $fdisplay(log_file, "request %0d %0d %s", stream, streams[stream].generation, ns_per_bit);
      end
    endfunction

    // Register access
    function bit address_mapped(bit [11:0] address, output bit read_only);
      int unsigned index;
      read_only = 0;
      index = 32'(address[8:2]);
      case (address)
        REG_ID, REG_VERSION, REG_POOL_FREE: begin
          read_only = 1;
          return 1;
        end
        REG_CONTROL, REG_STATUS, REG_SWEEP_INTERVAL: return 1;
        REG_STREAM_COMMAND, REG_STREAM_RATE_LO, REG_STREAM_RATE_HI, REG_STREAM_BURST,
            REG_STREAM_CONFIG:
        return 1;
        REG_STREAM_E2F_LO, REG_STREAM_E2F_HI, REG_STREAM_BUCKET_LO, REG_STREAM_BUCKET_HI,
            REG_STREAM_PASS, REG_STREAM_DISCARD, REG_COUNT_UNCONFIGURED, REG_COUNT_UNMAPPED,
            REG_COUNT_ARRIVAL, REG_COUNT_POOL: begin
          read_only = 1;
          return 1;
        end
        default: ;
      endcase
      case (address[11:9])
        3'd2: return index < num_groups;
        3'd3: return index < num_keys;
        3'd4: begin
          read_only = 1;
          return index < num_queues;
        end
        3'd5: begin
          read_only = 1;
          return index < num_queues;
        end
        default: return 0;
      endcase
    endfunction

    function void refuse(error_code_e code, output bit expect_slverr);
      last_error = code;
      expect_slverr = 1;
    endfunction

    function void apb(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                      longint unsigned now_ext, output bit expect_slverr,
                      output bit [31:0] expect_rdata, output bit known);
      bit [11:0] address;
      bit read_only;
      int unsigned index;

      expect_slverr = 0;
      expect_rdata = '0;
      known = 1;
      address = addr;
      index = 32'(address[8:2]);

      // Access rules, an unaligned address being unmapped
      if (address[1:0] != 2'b00 || !address_mapped(address, read_only)) begin
        refuse(ERROR_ADDRESS, expect_slverr);
        return;
      end
      if (write && read_only) begin
        refuse(ERROR_ADDRESS, expect_slverr);
        return;
      end
      if (write && strb != 4'b1111) begin
        refuse(ERROR_STROBE, expect_slverr);
        return;
      end

      if (write) apb_write(address, index, wdata, longint'(now_ext), expect_slverr);
      else apb_read(address, index, expect_rdata, known);
    endfunction

    function void apb_read(bit [11:0] address, int unsigned index, output bit [31:0] rdata,
                           output bit known);
      rdata = '0;
      known = 1;
      case (address)
        REG_ID: rdata = ID_VALUE;
        REG_VERSION: rdata = VERSION_VALUE;
        REG_CONTROL: rdata = control_value;
        REG_STATUS: rdata = 32'(last_error);
        REG_SWEEP_INTERVAL: rdata = sweep_interval;
        REG_POOL_FREE: begin
          rdata = 32'(num_descriptors - queued_total);
          known = traffic_settled() && external_outstanding == 0 &&
              (transfer_cycles.size() == 0 ||
               current_cycle - transfer_cycles[$] > credit_return_cycles);
        end
        REG_STREAM_COMMAND: rdata = command_value;
        REG_STREAM_RATE_LO: rdata = staging_rate_low;
        REG_STREAM_RATE_HI: rdata = staging_rate_high;
        REG_STREAM_BURST: rdata = staging_burst;
        REG_STREAM_CONFIG: rdata = staging_config;
        REG_STREAM_E2F_LO: rdata = result_e2f_low;
        REG_STREAM_E2F_HI: rdata = result_e2f_high;
        REG_STREAM_BUCKET_LO: begin
          rdata = result_bucket_low;
          known = result_bucket_known;
        end
        REG_STREAM_BUCKET_HI: begin
          rdata = result_bucket_high;
          known = result_bucket_known;
        end
        REG_STREAM_PASS: begin
          rdata = result_pass;
          known = result_counters_known;
        end
        REG_STREAM_DISCARD: begin
          rdata = result_discard;
          known = result_counters_known;
        end
        REG_COUNT_UNCONFIGURED: begin
          rdata = unconfigured_count;
          known = traffic_settled() && !external_seen;
        end
        REG_COUNT_UNMAPPED: begin
          rdata = unmapped_count;
          known = traffic_settled() && !external_seen;
        end
        REG_COUNT_ARRIVAL: begin
          rdata = arrival_count;
          known = traffic_settled() && !external_seen;
        end
        REG_COUNT_POOL: begin
          rdata = pool_count;
          known = traffic_settled() && !external_seen;
        end
        default: begin
          case (address[11:9])
            3'd2: rdata = group_mrt[index];
            3'd3: begin
              if (qmap_valid[index]) rdata = (32'd1 << QMAP_VALID_BIT) | qmap_queue[index];
              // A removed entry reads its valid bit clear, its queue field is not specified
              known = qmap_valid[index] || !qmap_written[index];
            end
            3'd4: begin
              rdata = queues[index].size();
              known = !external_port.exists(index / queues_per_port) &&
                  !(remap_pending && (index == remap_old_queue || index == remap_new_queue)) &&
                  traffic_settled() &&
                  current_cycle - last_transfer_of_queue[index] > occupancy_cycles;
            end
            3'd5: begin
              if (owner_valid[index]) begin
                rdata = (32'd1 << OWNER_VALID_BIT) | (owner_key[index] & 1) |
                    (((owner_key[index] >> 1) & ((1 << port_width) - 1)) << OWNER_INGRESS_LSB) |
                    ((owner_key[index] >> (port_width + 1)) << OWNER_EGRESS_LSB);
              end
            end
            default: ;
          endcase
        end
      endcase
    endfunction

    function void apb_write(bit [11:0] address, int unsigned index, bit [31:0] wdata, longint now,
                            output bit expect_slverr);
      expect_slverr = 0;
      case (address)
        REG_CONTROL: control_value = wdata & 32'h3;
        REG_STATUS: last_error = ERROR_NONE;
        REG_SWEEP_INTERVAL: begin
          if (wdata[SWEEP_INTERVAL_W-1:0] != 0 &&
              wdata[SWEEP_INTERVAL_W-1:0] < SWEEP_INTERVAL_W'(SWEEP_INTERVAL_MIN)) begin
            refuse(ERROR_SWEEP_RANGE, expect_slverr);
            return;
          end
          sweep_interval = wdata & 32'hF_FFFF;
          if (sweep_interval == 0 && !sweep_stopped) begin
            sweep_stopped = 1;
            sweep_stopped_cycle = current_cycle;
          end else if (sweep_interval != 0) begin
            sweep_stopped = 0;
          end
        end
        REG_STREAM_COMMAND: stream_command(wdata, now, expect_slverr);
        REG_STREAM_RATE_LO: staging_rate_low = wdata;
        REG_STREAM_RATE_HI: staging_rate_high = wdata & 32'h3F;
        REG_STREAM_BURST: staging_burst = wdata & 32'hFF_FFFF;
        REG_STREAM_CONFIG: begin
          staging_config = (staging_config & (32'd1 << CONFIG_CONFIGURED_BIT)) |
              (wdata & ((32'd1 << CONFIG_ENABLE_BIT) | 32'h7F));
        end
        default: begin
          case (address[11:9])
            3'd2: begin
              if (wdata[31:28] != 0) begin
                refuse(ERROR_MRT_RANGE, expect_slverr);
              end else begin
                check_order_group(index);
                group_mrt[index] = 32'(wdata[27:0]);
              end
            end
            3'd3: qmap_write(index, wdata, expect_slverr);
            default: ;
          endcase
        end
      endcase
    endfunction

    // Frames still in flight could fall on either side of a table change
    function void check_order_stream(int unsigned stream);
      if (external_stream.exists(stream)) return;
      if (current_cycle - streams[stream].last_ingress_cycle <= settle_cycles) begin
        fail($sformatf(
             "command on stream %0d in cycle %0d, %0d cycles after its last frame: order unknown",
             stream,
             current_cycle,
             current_cycle - streams[stream].last_ingress_cycle
             ));
      end
    endfunction

    function void check_order_group(int unsigned group);
      if (external_group.exists(group)) return;
      if (current_cycle - group_last_ingress[group] <= settle_cycles) begin
        fail($sformatf(
             "group %0d written in cycle %0d, %0d cycles after its last frame: order unknown",
             group,
             current_cycle,
             current_cycle - group_last_ingress[group]
             ));
      end
    endfunction

    function void stream_command(bit [31:0] wdata, longint now, output bit expect_slverr);
      int unsigned stream;
      bit [1:0] operation;
      longint unsigned ns_per_bit;
      int unsigned burst;
      int unsigned group;
      longint unsigned e2f;
      nat_model_stream row;

      expect_slverr = 0;
      stream = 32'(wdata[9:0]);
      operation = wdata[COMMAND_OP_LSB+:2];
      if (stream >= num_streams) begin
        refuse(ERROR_STREAM_RANGE, expect_slverr);
        return;
      end
      row = streams[stream];

      case (operation)
        STREAM_OP_WRITE: begin
          ns_per_bit = 64'({staging_rate_high[5:0], staging_rate_low});
          burst = 32'(staging_burst[23:0]);
          group = 32'(staging_config[6:0]);
          e2f = (64'(burst) * ns_per_bit) >> 8;
          if (ns_per_bit == 0) begin
            refuse(ERROR_RATE_ZERO, expect_slverr);
            return;
          end
          if (group >= num_groups) begin
            refuse(ERROR_GROUP_RANGE, expect_slverr);
            return;
          end
          if (e2f > 64'(E2fLimit)) begin
            refuse(ERROR_E2F_RANGE, expect_slverr);
            return;
          end
          check_order_stream(stream);
          if (row.configured && row.group != group) check_order_group(row.group);
          if (!row.configured) begin
            // Full bucket for every frame accepted after completion
            row.configured = 1;
            row.bucket = now - ArrivalSpan - longint'(e2f);
            row.bucket_exact = 0;
            row.pass_count = '0;
            row.discard_count = '0;
          end
          row.ns_per_bit = ns_per_bit;
          row.burst = burst;
          row.e2f = longint'(e2f);
          row.group = group;
          row.enable = staging_config[CONFIG_ENABLE_BIT];
          generation_count[stream]++;
          row.generation = generation_count[stream];
          staging_config[CONFIG_CONFIGURED_BIT] = 1'b1;
          result_e2f_low = e2f[31:0];
          result_e2f_high = 32'(e2f[45:32]);
          if (log_file != 0) begin
            $fdisplay(log_file, "config %0d %0d %0d %0d %s", stream, row.generation, ns_per_bit,
                      burst, row.requested);
          end
        end
        STREAM_OP_READ: begin
          if (!row.configured) begin
            staging_rate_low = '0;
            staging_rate_high = '0;
            staging_burst = '0;
            staging_config = '0;
            result_e2f_low = '0;
            result_e2f_high = '0;
            result_bucket_low = '0;
            result_bucket_high = '0;
            result_pass = '0;
            result_discard = '0;
            result_bucket_known = 1;
            result_counters_known = 1;
          end else begin
            staging_rate_low = row.ns_per_bit[31:0];
            staging_rate_high = 32'(row.ns_per_bit[37:32]);
            staging_burst = row.burst;
            staging_config = (32'd1 << CONFIG_CONFIGURED_BIT) |
                (32'(row.enable) << CONFIG_ENABLE_BIT) | row.group;
            result_e2f_low = row.e2f[31:0];
            result_e2f_high = 32'(row.e2f[45:32]);
            result_bucket_low = row.bucket[31:0];
            result_bucket_high = 32'(row.bucket[47:32]);
            result_pass = row.pass_count;
            result_discard = row.discard_count;
            result_counters_known = stream_settled(stream) && !external_stream.exists(stream);
            // The sweeper may have clamped a full bucket, and the first WRITE
            // takes its time from a cycle the bench does not see
            result_bucket_known = result_counters_known && row.bucket_exact &&
                (row.bucket + row.e2f > now - ArrivalSpan ||
                 (sweep_stopped && sweep_stopped_cycle < row.charge_cycle));
          end
        end
        default: begin
          // The configured bit follows every command that reaches the table, refused or not
          staging_config[CONFIG_CONFIGURED_BIT] = row.configured;
          if (!row.configured) begin
            refuse(ERROR_NOT_CONFIGURED, expect_slverr);
            return;
          end
          check_order_stream(stream);
          row.enable = (operation == STREAM_OP_ENABLE);
        end
      endcase
      command_value = wdata & 32'h3_03FF;
    endfunction

    function void qmap_write(int unsigned key, bit [31:0] wdata, output bit expect_slverr);
      int unsigned queue_index;
      int unsigned egress_port;

      expect_slverr = 0;
      queue_index   = 32'(wdata[6:0]);
      egress_port   = key >> (port_width + 1);
      if (wdata[QMAP_VALID_BIT]) begin
        if (queue_index >= num_queues) begin
          refuse(ERROR_QUEUE_RANGE, expect_slverr);
          return;
        end
        if (queue_index / queues_per_port != egress_port) begin
          refuse(ERROR_QMAP_PORT, expect_slverr);
          return;
        end
        if (owner_valid[queue_index] && owner_key[queue_index] != key) begin
          refuse(ERROR_QMAP_OWNED, expect_slverr);
          return;
        end
      end
      if (open_remap && current_cycle - key_last_ingress[key] <= settle_cycles &&
          wdata[QMAP_VALID_BIT] && qmap_valid[key] && qmap_queue[key] != queue_index &&
          queues[queue_index].size() == 0 && !remap_pending) begin
        remap_pending = 1;
        remap_old_queue = qmap_queue[key];
        remap_new_queue = queue_index;
        remap_install_seen = early_install.exists(queue_index);
        if (remap_install_seen) remap_install_cycle = early_install[queue_index];
        early_install.delete(queue_index);
      end else if (current_cycle - key_last_ingress[key] <= settle_cycles) begin
        fail($sformatf(
             "qmap key %0d written in cycle %0d, %0d cycles after its last frame: order unknown",
             key,
             current_cycle,
             current_cycle - key_last_ingress[key]
             ));
      end
      qmap_written[key] = 1;

      // Release the old queue
      if (qmap_valid[key] && (!wdata[QMAP_VALID_BIT] || qmap_queue[key] != queue_index)) begin
        set_owner(qmap_queue[key], 0, 0);
        qmap_valid[key] = 0;
      end
      if (wdata[QMAP_VALID_BIT]) begin
        qmap_valid[key] = 1;
        qmap_queue[key] = queue_index;
        set_owner(queue_index, 1, key);
      end
    endfunction

    // The new queue holds new_occupancy frames: those at the tail of the old queue that are not
    // yet at its head move over, in order, with any frames that reached the new queue after the
    // write. The returned count is the number moved.
    function int resolve_remap(int unsigned new_occupancy);
      int moved;
      nat_model_frame frame;
      nat_model_frame moving[$];
      if (!remap_pending) begin
        fail("resolve_remap without an open qmap write");
        return -1;
      end
      remap_pending = 0;
      if (early_install.size() != 0) fail("head install on a queue the model holds empty");
      early_install.delete();
      moved = int'(new_occupancy) - queues[remap_new_queue].size();
      if (moved < 0 || moved > queues[remap_old_queue].size()) begin
        fail($sformatf(
             "queue %0d holds %0d frames, which no split of queue %0d gives",
             remap_new_queue,
             new_occupancy,
             remap_old_queue
             ));
        return -1;
      end
      for (int k = 0; k < moved; k++) begin
        frame = queues[remap_old_queue].pop_back();
        if (frame.installed) begin
          fail($sformatf(
               "%s moved to queue %0d after its install", frame_name(frame), remap_new_queue));
        end
        frame.queue_index = remap_new_queue;
        moving.push_front(frame);
      end
      if (moved > 0 && queues[remap_new_queue].size() > 0 && queues[remap_new_queue][0].installed)
      begin
        remap_install_seen = 1;
        remap_install_cycle = queues[remap_new_queue][0].install_cycle;
        queues[remap_new_queue][0].installed = 0;
      end
      foreach (queues[remap_new_queue][i]) moving.push_back(queues[remap_new_queue][i]);
      queues[remap_new_queue] = moving;
      if (remap_install_seen) begin
        if (queues[remap_new_queue].size() == 0) begin
          fail($sformatf("head install on queue %0d, which no frame reached", remap_new_queue));
        end else begin
          queues[remap_new_queue][0].installed = 1;
          queues[remap_new_queue][0].install_cycle = remap_install_cycle;
          active_heads[remap_new_queue] = 1;
        end
      end
      return moved;
    endfunction

    // Frames left in a queue whose class changes suspend the priority rule
    function void set_owner(int unsigned queue_index, bit valid, int unsigned key);
      bit old_class;
      old_class = queue_class(queue_index);
      owner_valid[queue_index] = valid;
      owner_key[queue_index] = key;
      if (valid) queue_class_held[queue_index] = key[0];
      if (queue_class(queue_index) != old_class && queues[queue_index].size() > 0) begin
        class_changed[queue_index] = 1;
      end
    endfunction

  endclass

endpackage
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
