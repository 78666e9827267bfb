// Shared widths, limits and register map of Nantahala-ATS
package nat_pkg;

  // Release sizes
  localparam int unsigned NUM_PORTS = 8;
  localparam int unsigned QUEUES_PER_PORT = 16;
  localparam int unsigned NUM_STREAMS = 1024;
  localparam int unsigned NUM_GROUPS = 128;
  localparam int unsigned NUM_DESCRIPTORS = 4096;

  // Field widths
  localparam int unsigned TIME_W = 48;
  localparam int unsigned TIME_FRAC_W = 16;
  localparam int unsigned EPOCH_W = 16;
  localparam int unsigned BUFFER_W = 16;
  localparam int unsigned LENGTH_W = 14;
  localparam int unsigned CLASS_W = 1;
  localparam int unsigned NUM_CLASSES = 2;
  localparam int unsigned RATE_W = 38;
  localparam int unsigned BURST_W = 24;
  localparam int unsigned E2F_W = 46;
  localparam int unsigned MRT_W = 28;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned SWEEP_INTERVAL_W = 20;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  typedef logic [TIME_W-1:0] timestamp_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [BUFFER_W-1:0] buffer_t;
  typedef logic [LENGTH_W-1:0] length_t;
  typedef logic [RATE_W-1:0] rate_t;
  typedef logic [BURST_W-1:0] burst_t;
  typedef logic [E2F_W-1:0] e2f_t;
  typedef logic [MRT_W-1:0] mrt_t;
  typedef logic [COUNTER_W-1:0] counter_t;

  // Time limits, in time LSB (2^-16 ns)
  localparam timestamp_t HALF_RANGE = timestamp_t'(1) << 47;
  localparam timestamp_t ARRIVAL_WINDOW = timestamp_t'(1) << 40;
  localparam timestamp_t PENDING_WINDOW = (timestamp_t'(1) << 44) + (timestamp_t'(1) << 40);
  localparam logic [63:0] E2F_MAX = 64'd1 << 45;

  // Stream command operations
  typedef enum logic [1:0] {
    STREAM_OP_READ = 2'd0,
    STREAM_OP_WRITE = 2'd1,
    STREAM_OP_ENABLE = 2'd2,
    STREAM_OP_DISABLE = 2'd3
  } stream_op_e;

  // Error codes of refused register accesses
  typedef enum logic [7:0] {
    ERROR_NONE = 8'd0,
    ERROR_QMAP_PORT = 8'd1,
    ERROR_QMAP_OWNED = 8'd2,
    ERROR_E2F_RANGE = 8'd3,
    ERROR_MRT_RANGE = 8'd4,
    ERROR_RATE_ZERO = 8'd5,
    ERROR_STREAM_RANGE = 8'd6,
    ERROR_NOT_CONFIGURED = 8'd7,
    ERROR_ADDRESS = 8'd8,
    ERROR_STROBE = 8'd9,
    ERROR_GROUP_RANGE = 8'd10,
    ERROR_QUEUE_RANGE = 8'd11,
    ERROR_SWEEP_RANGE = 8'd12
  } error_code_e;

  // Register map (byte addresses)
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CONTROL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_SWEEP_INTERVAL = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_POOL_FREE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_STREAM_COMMAND = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_STREAM_RATE_LO = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_STREAM_RATE_HI = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_STREAM_BURST = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_STREAM_CONFIG = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_STREAM_E2F_LO = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_STREAM_E2F_HI = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_STREAM_BUCKET_LO = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_STREAM_BUCKET_HI = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_STREAM_PASS = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_STREAM_DISCARD = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_COUNT_UNCONFIGURED = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_COUNT_UNMAPPED = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_COUNT_ARRIVAL = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_COUNT_POOL = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] REG_GROUP_MRT_BASE = 12'h400;
  localparam logic [APB_ADDR_W-1:0] REG_QMAP_BASE = 12'h600;
  localparam logic [APB_ADDR_W-1:0] REG_QUEUE_OCCUPANCY_BASE = 12'h800;
  localparam logic [APB_ADDR_W-1:0] REG_QUEUE_OWNER_BASE = 12'hA00;

  localparam logic [31:0] ID_VALUE = 32'h4E41_5453;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [SWEEP_INTERVAL_W-1:0] SWEEP_INTERVAL_RESET = 20'd1024;
  localparam logic [SWEEP_INTERVAL_W-1:0] SWEEP_INTERVAL_MIN = 20'd16;

  // Field positions
  localparam int unsigned CONTROL_GATE_ENABLE_BIT = 0;
  localparam int unsigned CONTROL_GATE_TEST_BIT = 1;
  localparam int unsigned COMMAND_OP_LSB = 16;
  localparam int unsigned CONFIG_ENABLE_BIT = 16;
  localparam int unsigned CONFIG_CONFIGURED_BIT = 31;
  localparam int unsigned QMAP_VALID_BIT = 31;
  localparam int unsigned OWNER_VALID_BIT = 31;
  localparam int unsigned OWNER_INGRESS_LSB = 4;
  localparam int unsigned OWNER_EGRESS_LSB = 8;

  // Time arithmetic as prefix trees. Synthesis builds a plain 48-bit add or
  // compare as a ripple chain of about 48 cells, which misses the clock.
  localparam int unsigned TREE_W = 1 << $clog2(TIME_W);

  // Unsigned a < b on all but the top bit
  function automatic logic time_below(logic [TIME_W-2:0] a, logic [TIME_W-2:0] b);
    logic [TREE_W-1:0] less;
    logic [TREE_W-1:0] same;
    less = '0;
    same = '1;
    less[TIME_W-2:0] = ~a & b;
    same[TIME_W-2:0] = ~(a ^ b);
    for (int unsigned span = 1; span < TREE_W; span = 2 * span) begin
      for (int unsigned index = 0; index + span < TREE_W; index = index + 2 * span) begin
        less[index] = less[index+span] | (same[index+span] & less[index]);
        same[index] = same[index+span] & same[index];
      end
    end
    return less[0];
  endfunction

  // Modular order: a is at or before b, that is (b - a) mod 2^48 < 2^47
  function automatic logic time_at_or_before(timestamp_t a, timestamp_t b);
    return !(b[TIME_W-1] ^ a[TIME_W-1] ^ time_below(b[TIME_W-2:0], a[TIME_W-2:0]));
  endfunction

  // Modular order: a is before b and not equal
  function automatic logic time_before(timestamp_t a, timestamp_t b);
    return (a != b) && time_at_or_before(a, b);
  endfunction

  // Carries into every bit of a + b + carry_in, and out of the top, by a
  // Kogge-Stone tree
  function automatic logic [TIME_W:0] time_carries(timestamp_t a, timestamp_t b, logic carry_in);
    timestamp_t group_generate;
    timestamp_t group_propagate;
    logic [TIME_W:0] carry;
    group_generate  = a & b;
    group_propagate = a ^ b;
    for (int unsigned span = 1; span < TIME_W; span = 2 * span) begin
      for (int index = TIME_W - 1; index >= int'(span); index--) begin
        group_generate[index] = group_generate[index]
            | (group_propagate[index] & group_generate[index-span]);
        group_propagate[index] = group_propagate[index] & group_propagate[index-span];
      end
    end
    carry[0] = carry_in;
    for (int unsigned index = 0; index < TIME_W; index++) begin
      carry[index+1] = group_generate[index] | (group_propagate[index] & carry_in);
    end
    return carry;
  endfunction

  // a + b + carry_in
  function automatic timestamp_t time_sum(timestamp_t a, timestamp_t b, logic carry_in);
    return a ^ b ^ time_carries(a, b, carry_in) [TIME_W-1:0];
  endfunction

  // a - b, with the borrow on top
  function automatic logic [TIME_W:0] time_difference(timestamp_t a, timestamp_t b);
    logic [TIME_W:0] carry;
    carry = time_carries(a, ~b, 1'b1);
    return {!carry[TIME_W], a ^ ~b ^ carry[TIME_W-1:0]};
  endfunction

  // The e2f a token tests its bucket against. A sweep takes the largest the
  // block accepts, so it keeps only buckets that a later WRITE raising e2f
  // still finds full.
  function automatic e2f_t bucket_e2f(logic sweep, e2f_t e2f);
    return sweep ? E2F_W'(E2F_MAX) : e2f;
  endfunction

  function automatic int unsigned width_of(int unsigned count);
    return (count > 1) ? $clog2(count) : 1;
  endfunction

  // Scheduler bundles. Their widths follow the build's stream, group, queue
  // and port counts, so each module takes its types from a class specialized
  // with its own widths. Lint wants a class in a file of its own name, which
  // these type-only classes inside the package cannot have.

  // Relay descriptor, as the ingress FIFO holds it
  /* verilator lint_off DECLFILENAME */
  virtual class relay_types #(
      int unsigned STREAM_W = width_of(NUM_STREAMS),
      int unsigned PORT_W   = width_of(NUM_PORTS)
  );
    /* verilator lint_on DECLFILENAME */
    typedef struct packed {
      buffer_t buffer;
      length_t length;
      logic [STREAM_W-1:0] stream;
      logic [PORT_W-1:0] ingress_port;
      logic [PORT_W-1:0] egress_port;
      logic class_bit;
      timestamp_t arrival_time;
    } descriptor_t;
  endclass

  // Stream rows, commands and stage tokens of the scheduler pipeline
  /* verilator lint_off DECLFILENAME */
  virtual class sched_types #(
      int unsigned QUEUE_W  = width_of(NUM_PORTS * QUEUES_PER_PORT),
      int unsigned STREAM_W = width_of(NUM_STREAMS),
      int unsigned GROUP_W  = width_of(NUM_GROUPS)
  );
    /* verilator lint_on DECLFILENAME */

    // Stream settings and bucket state, in the bit order of the stream RAM
    typedef struct packed {
      counter_t discard;
      counter_t pass;
      timestamp_t bucket;
      e2f_t e2f;
      burst_t burst;
      rate_t rate;
      logic [GROUP_W-1:0] group;
      logic enable;
    } stream_row_t;

    // Stream command held while it is in flight
    typedef struct packed {
      stream_op_e op;
      rate_t rate;
      burst_t burst;
      e2f_t e2f;
      logic [GROUP_W-1:0] group;
      logic enable;
    } command_t;

    // Token in stage S2
    typedef struct packed {
      logic sweep;
      logic command;
      logic copy;
      logic active;
      logic mapped;
      logic in_window;
      logic row_read;
      logic [STREAM_W-1:0] stream;
      logic [GROUP_W-1:0] sweep_group;
      buffer_t buffer;
      length_t length;
      timestamp_t arrival;
      logic [QUEUE_W-1:0] queue_index;
    } s2_token_t;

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

    // Token in stage A, with the terms that A adds to B and G
    typedef struct packed {
      meta_t meta;
      stream_row_t row;
      logic burst_ok;
      timestamp_t recovery;
      timestamp_t deadline;
      timestamp_t arrival_less_e2f;
      timestamp_t difference;
      timestamp_t double_difference;
      timestamp_t arrival_difference;
      logic recovery_short;
    } sa_token_t;

    // Token in stage W: the writes, pulses and enqueue that B decided
    typedef struct packed {
      logic command;
      logic [STREAM_W-1:0] stream;
      buffer_t buffer;
      length_t length;
      logic [QUEUE_W-1:0] queue_index;
      timestamp_t eligibility_time;
      logic enqueue;
      logic released;
      logic count_unconfigured;
      logic count_unmapped;
      logic count_arrival;
      logic count_pool;
      logic row_write;
      stream_row_t row;
      logic group_write;
      logic [GROUP_W-1:0] group_index;
      timestamp_t group_time;
      logic flag_write;
      logic response;
      logic configured;
    } sw_token_t;
  endclass

endpackage
