// Scheduler reference: the frame update applied one token at a time, in extended time
package nat_sched_ref_pkg;

  // Extended time in LSB; a test never runs long enough to wrap it
  typedef longint signed xtime_t;
  typedef longint unsigned uword_t;

  localparam xtime_t ARRIVAL_WINDOW = 64'sd1 << 40;
  localparam xtime_t E2F_LIMIT = 64'sd1 << 45;
  localparam longint unsigned TIME_MASK = (64'd1 << 48) - 1;

  typedef enum int {
    OUTCOME_KEPT,
    OUTCOME_UNCONFIGURED,
    OUTCOME_UNMAPPED,
    OUTCOME_ARRIVAL,
    OUTCOME_BURST,
    OUTCOME_RESIDENCE,
    OUTCOME_POOL,
    OUTCOME_CHAIN_DISCARD
  } outcome_e;

  typedef struct {
    bit configured;
    bit enable;
    int unsigned group;
    longint unsigned rate;
    longint unsigned burst;
    longint unsigned e2f;
    xtime_t bucket;
    int unsigned pass;
    int unsigned discard;
  } stream_row_t;

  typedef struct {
    outcome_e outcome;
    int unsigned queue;
    xtime_t eligibility;
  } verdict_t;

  class sched_ref;
    int unsigned num_streams;
    int unsigned num_groups;
    int unsigned num_descriptors;

    stream_row_t rows[];
    bit group_valid[];
    xtime_t group_time[];
    int unsigned credits;
    int unsigned count_unconfigured;
    int unsigned count_unmapped;
    int unsigned count_arrival;
    int unsigned count_pool;

    // Copy chain of the current frame
    bit have_previous;
    int unsigned previous_stream;
    int unsigned previous_buffer;
    longint unsigned previous_arrival;
    bit chain_resolved;
    bit chain_kept;
    xtime_t chain_time;

    function new(int unsigned num_streams, int unsigned num_groups, int unsigned num_descriptors);
      this.num_streams = num_streams;
      this.num_groups = num_groups;
      this.num_descriptors = num_descriptors;
      rows = new[num_streams];
      group_valid = new[num_groups];
      group_time = new[num_groups];
      reset();
    endfunction

    function void reset();
      foreach (rows[s]) rows[s] = '{default: 0};
      foreach (group_valid[g]) begin
        group_valid[g] = 1'b0;
        group_time[g]  = 0;
      end
      credits = num_descriptors;
      count_unconfigured = 0;
      count_unmapped = 0;
      count_arrival = 0;
      count_pool = 0;
      have_previous = 1'b0;
      chain_resolved = 1'b0;
      chain_kept = 1'b0;
      chain_time = 0;
    endfunction

    static function longint unsigned empty_to_full(longint unsigned burst, longint unsigned rate);
      return (burst * rate) >> 8;
    endfunction

    static function longint unsigned recovery(longint unsigned length, longint unsigned rate);
      return (8 * length * rate + 255) >> 8;
    endfunction

    static function xtime_t max_time(xtime_t x, xtime_t y);
      return (x > y) ? x : y;
    endfunction

    // Stream commands
    function void write(int unsigned stream, longint unsigned rate, longint unsigned burst,
                        int unsigned group, bit enable, xtime_t now);
      longint unsigned e2f = empty_to_full(burst, rate);
      if (!rows[stream].configured) begin
        rows[stream].configured = 1'b1;
        rows[stream].bucket = now - ARRIVAL_WINDOW - xtime_t'(e2f);
        rows[stream].pass = 0;
        rows[stream].discard = 0;
      end
      rows[stream].rate = rate;
      rows[stream].burst = burst;
      rows[stream].e2f = e2f;
      rows[stream].group = group;
      rows[stream].enable = enable;
    endfunction

    function void set_enable(int unsigned stream, bit enable);
      if (rows[stream].configured) rows[stream].enable = enable;
    endfunction

    function stream_row_t read(int unsigned stream);
      stream_row_t row;
      row = '{default: 0};
      if (rows[stream].configured) row = rows[stream];
      return row;
    endfunction

    // Sweep of stream s and its group
    function void sweep(int unsigned stream, int unsigned group, xtime_t now);
      xtime_t sweep_arrival = now - ARRIVAL_WINDOW;
      if (group_valid[group]) group_time[group] = max_time(group_time[group], sweep_arrival);
      // The test uses the largest accepted e2f, not the row's own
      if (rows[stream].configured) begin
        if (rows[stream].bucket + E2F_LIMIT <= sweep_arrival)
          rows[stream].bucket = sweep_arrival - E2F_LIMIT;
      end
    endfunction

    // One frame token; the queue comes from the caller's qmap lookup
    function verdict_t frame(int unsigned stream, int unsigned buffer, int unsigned length,
                             longint unsigned arrival, bit mapped, int unsigned queue,
                             longint unsigned mrt, xtime_t now);
      verdict_t verdict;
      bit is_copy;
      longint unsigned age;
      xtime_t a;
      verdict.queue = queue;
      verdict.eligibility = 0;

      is_copy = have_previous && stream == previous_stream && buffer == previous_buffer &&
          arrival == previous_arrival;
      have_previous = 1'b1;
      previous_stream = stream;
      previous_buffer = buffer;
      previous_arrival = arrival;
      if (!is_copy) chain_resolved = 1'b0;

      // Checks 1 to 3
      if (stream >= num_streams || !rows[stream].configured || !rows[stream].enable) begin
        count_unconfigured++;
        verdict.outcome = OUTCOME_UNCONFIGURED;
        return verdict;
      end
      if (!mapped) begin
        count_unmapped++;
        verdict.outcome = OUTCOME_UNMAPPED;
        return verdict;
      end
      age = (uword_t'(now) - arrival) & TIME_MASK;
      if (age > uword_t'(ARRIVAL_WINDOW)) begin
        count_arrival++;
        verdict.outcome = OUTCOME_ARRIVAL;
        return verdict;
      end
      a = now - xtime_t'(age);

      // Resolved chain: the verdict of the copy that charged
      if (is_copy && chain_resolved) begin
        if (!chain_kept) begin
          rows[stream].discard++;
          verdict.outcome = OUTCOME_CHAIN_DISCARD;
        end else if (credits == 0) begin
          count_pool++;
          rows[stream].discard++;
          verdict.outcome = OUTCOME_POOL;
        end else begin
          credits--;
          rows[stream].pass++;
          verdict.outcome = OUTCOME_KEPT;
          verdict.eligibility = chain_time;
        end
        return verdict;
      end

      // Full update
      begin
        stream_row_t row = rows[stream];
        int unsigned group = row.group;
        xtime_t recovery_time = xtime_t'(recovery(length, row.rate));
        xtime_t start = row.bucket + recovery_time;
        xtime_t full = row.bucket + xtime_t'(row.e2f);
        xtime_t eligibility = max_time(a, start);
        if (group_valid[group]) eligibility = max_time(eligibility, group_time[group]);
        verdict.eligibility = eligibility;

        if (8 * uword_t'(length) > row.burst) begin
          rows[stream].discard++;
          chain_resolved = 1'b1;
          chain_kept = 1'b0;
          verdict.outcome = OUTCOME_BURST;
          return verdict;
        end
        if (eligibility > a + (xtime_t'(mrt) << 16)) begin
          rows[stream].discard++;
          chain_resolved = 1'b1;
          chain_kept = 1'b0;
          verdict.outcome = OUTCOME_RESIDENCE;
          return verdict;
        end
        if (credits == 0) begin
          count_pool++;
          rows[stream].discard++;
          verdict.outcome = OUTCOME_POOL;
          return verdict;
        end

        credits--;
        group_valid[group] = 1'b1;
        group_time[group]  = eligibility;
        if (eligibility < full) rows[stream].bucket = start;
        else if (8 * uword_t'(length) == row.burst) rows[stream].bucket = eligibility;
        else rows[stream].bucket = eligibility - xtime_t'(row.e2f) + recovery_time;
        rows[stream].pass++;
        chain_resolved = 1'b1;
        chain_kept = 1'b1;
        chain_time = eligibility;
        verdict.outcome = OUTCOME_KEPT;
        return verdict;
      end
    endfunction

  endclass

endpackage
