// The APB4 slave of the block, with the settings, the tables and the counters.
// Every transfer is decoded in its setup cycle, which also registers the address.
// The access cycle then selects the read data from flops, so a plain register
// completes with no wait state. Stream commands hold pready low
// through the empty-to-full multiply and the scheduler's round trip, and a
// queue map write holds it low until no frame still carries a lookup of the
// old entry.
module nat_regs #(
    parameter int unsigned NUM_PORTS = nat_pkg::NUM_PORTS,
    parameter int unsigned QUEUES_PER_PORT = nat_pkg::QUEUES_PER_PORT,
    parameter int unsigned NUM_STREAMS = nat_pkg::NUM_STREAMS,
    parameter int unsigned NUM_GROUPS = nat_pkg::NUM_GROUPS,
    parameter int unsigned NUM_DESCRIPTORS = nat_pkg::NUM_DESCRIPTORS,
    localparam int unsigned NUM_QUEUES = NUM_PORTS * QUEUES_PER_PORT,
    localparam int unsigned PORT_W = nat_pkg::width_of(NUM_PORTS),
    localparam int unsigned QUEUE_W = nat_pkg::width_of(NUM_QUEUES),
    localparam int unsigned STREAM_W = nat_pkg::width_of(NUM_STREAMS),
    localparam int unsigned GROUP_W = nat_pkg::width_of(NUM_GROUPS),
    localparam int unsigned KEY_W = 2 * PORT_W + nat_pkg::CLASS_W,
    localparam int unsigned NUM_KEYS = 1 << KEY_W
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic [nat_pkg::APB_ADDR_W-1:0] paddr,
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    input  logic [nat_pkg::APB_DATA_W-1:0] pwdata,
    input  logic [                    3:0] pstrb,
    input  logic [                    2:0] pprot,
    output logic [nat_pkg::APB_DATA_W-1:0] prdata,
    output logic                           pready,
    output logic                           pslverr,

    nat_stream_cmd_if.regs stream_cmd,
    nat_tables_if.regs     tables,
    nat_status_if.regs     status,
    nat_power_if.regs      power
);

  import nat_pkg::*;

  // Register fields
  localparam int unsigned COMMAND_STREAM_W = 10;
  localparam int unsigned CONFIG_GROUP_W = 7;
  localparam int unsigned QMAP_QUEUE_W = 7;
  localparam int unsigned OWNER_PORT_W = 3;
  localparam int unsigned STATUS_CODE_W = 8;
  localparam int unsigned RATE_LO_W = 32;
  localparam int unsigned RATE_HI_W = RATE_W - RATE_LO_W;

  // Table regions: 128 words each, aligned to 512 bytes
  localparam int unsigned TABLE_INDEX_W = 7;
  localparam int unsigned TABLE_INDEX_LSB = 2;
  localparam int unsigned REGION_LSB = TABLE_INDEX_LSB + TABLE_INDEX_W;
  localparam int unsigned REGION_W = APB_ADDR_W - REGION_LSB;
  localparam int unsigned TABLE_SIZE = 1 << TABLE_INDEX_W;

  localparam int unsigned POOL_COUNT_W = $clog2(NUM_DESCRIPTORS + 1);

  if (NUM_GROUPS > TABLE_SIZE || NUM_KEYS > TABLE_SIZE || NUM_QUEUES > TABLE_SIZE ||
      STREAM_W > COMMAND_STREAM_W || PORT_W > OWNER_PORT_W || POOL_COUNT_W > APB_DATA_W)
  begin : g_size_check
    $error("nat_regs: sizes exceed the register map");
  end

  typedef enum logic [2:0] {
    APB_IDLE,
    APB_RESPOND,
    APB_MULTIPLY,
    APB_REQUEST,
    APB_RESPONSE,
    APB_QMAP_CHECK,
    APB_QMAP_SETTLE
  } apb_state_e;

  // pprot carries no meaning here, and the state alone tells a setup cycle
  // from an access cycle
  logic unused_inputs;
  assign unused_inputs = ^{pprot, penable};

  // Settings
  logic gate_enable;
  logic gate_test;
  logic [SWEEP_INTERVAL_W-1:0] sweep_interval;
  logic [STATUS_CODE_W-1:0] status_code;

  // Stream staging
  rate_t stage_rate;
  burst_t stage_burst;
  logic [CONFIG_GROUP_W-1:0] stage_group;
  logic stage_enable;
  logic result_configured;
  e2f_t result_e2f;
  timestamp_t result_bucket;
  counter_t result_pass;
  counter_t result_discard;

  // Captured command and queue map write
  logic [COMMAND_STREAM_W-1:0] command_stream;
  stream_op_e command_op;
  logic [COMMAND_STREAM_W-1:0] result_command_stream;
  stream_op_e result_command_op;
  logic [KEY_W-1:0] qmap_write_key;
  logic qmap_write_valid;
  logic [QMAP_QUEUE_W-1:0] qmap_write_queue;

  // Global counters
  counter_t count_unconfigured;
  counter_t count_unmapped;
  counter_t count_arrival;
  counter_t count_pool;

  // Queue map tables
  logic qmap_valid[NUM_KEYS];
  logic [QUEUE_W-1:0] qmap_queue[NUM_KEYS];
  logic owner_valid[NUM_QUEUES];
  logic [PORT_W-1:0] owner_egress[NUM_QUEUES];
  logic [PORT_W-1:0] owner_ingress[NUM_QUEUES];
  logic owner_class[NUM_QUEUES];
  error_code_e qmap_error;

  // Multiplier
  logic e2f_start;
  logic e2f_valid;
  e2f_t e2f_value;
  logic e2f_over;

  // APB state
  apb_state_e state;
  logic start;
  logic pready_q;
  logic pslverr_q;
  logic read_answer;
  logic qmap_changed_q;
  logic settled_seen_low;

  // Address decode
  logic aligned;
  logic [REGION_W-1:0] region;
  logic [TABLE_INDEX_W-1:0] table_index;
  logic [KEY_W-1:0] table_key;
  logic [PORT_W-1:0] table_key_egress;
  logic [PORT_W-1:0] table_key_ingress;
  logic in_mrt;
  logic in_qmap;
  logic in_occupancy;
  logic in_owner;
  logic [GROUP_W-1:0] table_group;

  assign aligned = (paddr[TABLE_INDEX_LSB-1:0] == '0);
  assign region = paddr[APB_ADDR_W-1:REGION_LSB];
  assign table_index = paddr[REGION_LSB-1:TABLE_INDEX_LSB];
  assign table_key = KEY_W'(table_index);
  assign table_key_egress = table_key[KEY_W-1-:PORT_W];
  assign table_key_ingress = table_key[CLASS_W+:PORT_W];
  assign table_group = GROUP_W'(table_index);

  assign in_mrt = aligned && (region == REG_GROUP_MRT_BASE[APB_ADDR_W-1:REGION_LSB]) &&
      (32'(table_index) < NUM_GROUPS);
  assign in_qmap = aligned && (region == REG_QMAP_BASE[APB_ADDR_W-1:REGION_LSB]) &&
      (32'(table_index) < NUM_KEYS) && (32'(table_key_egress) < NUM_PORTS) &&
      (32'(table_key_ingress) < NUM_PORTS);
  assign in_occupancy = aligned &&
      (region == REG_QUEUE_OCCUPANCY_BASE[APB_ADDR_W-1:REGION_LSB]) &&
      (32'(table_index) < NUM_QUEUES);
  assign in_owner = aligned && (region == REG_QUEUE_OWNER_BASE[APB_ADDR_W-1:REGION_LSB]) &&
      (32'(table_index) < NUM_QUEUES);

  // Access rights, decoded in the setup cycle
  logic mapped;
  logic writable;
  logic in_table;

  always_comb begin
    mapped   = 1'b1;
    writable = 1'b0;
    in_table = 1'b0;
    case (paddr)
      REG_ID, REG_VERSION, REG_POOL_FREE, REG_STREAM_E2F_LO, REG_STREAM_E2F_HI,
      REG_STREAM_BUCKET_LO, REG_STREAM_BUCKET_HI, REG_STREAM_PASS, REG_STREAM_DISCARD,
      REG_COUNT_UNCONFIGURED, REG_COUNT_UNMAPPED, REG_COUNT_ARRIVAL, REG_COUNT_POOL:
      writable = 1'b0;
      REG_CONTROL, REG_STATUS, REG_SWEEP_INTERVAL, REG_STREAM_COMMAND, REG_STREAM_RATE_LO,
      REG_STREAM_RATE_HI, REG_STREAM_BURST, REG_STREAM_CONFIG:
      writable = 1'b1;
      default: begin
        mapped   = in_mrt || in_qmap || in_occupancy || in_owner;
        writable = in_mrt || in_qmap;
        in_table = 1'b1;
      end
    endcase
  end

  // Read address, registered in the setup cycle with its decode. The read data is
  // selected from them in the access cycle, which keeps the table multiplexers off
  // the input paths and the address compares off the output paths.
  logic [APB_ADDR_W-1:0] read_address;
  logic [KEY_W-1:0] read_key;
  logic [QUEUE_W-1:0] read_queue;
  logic [GROUP_W-1:0] read_group;
  logic read_table;
  logic read_mrt;
  logic read_qmap;
  logic read_occupancy;
  logic read_owner;
  logic address_clk;

  nat_clock_gate #(
      .FLOPS(APB_ADDR_W + 5 + GROUP_W + KEY_W + QUEUE_W)
  ) u_address_gate (
      .clk(clk),
      .enable(start),
      .force_on(power.gate_force),
      .gated_clk(address_clk)
  );

  // Each table gets its own copy of the index, loaded only for a read of that table,
  // so that no one register drives the select lines of all three multiplexers
  always_ff @(posedge address_clk) begin
    if (start) begin
      read_address   <= paddr;
      read_table     <= in_table;
      read_mrt       <= in_mrt;
      read_qmap      <= in_qmap;
      read_occupancy <= in_occupancy;
      read_owner     <= in_owner;
      if (in_mrt) read_group <= table_group;
      if (in_qmap) read_key <= table_key;
      if (in_owner) read_queue <= QUEUE_W'(table_index);
    end
  end

  assign status.occupancy_queue = read_address[TABLE_INDEX_LSB+:QUEUE_W];

  // Read data, selected in the access cycle
  mrt_t mrt_read_value;
  logic [APB_DATA_W-1:0] register_value;
  logic [APB_DATA_W-1:0] table_value;
  logic [APB_DATA_W-1:0] read_value;

  always_comb begin
    register_value = '0;
    case (read_address)
      REG_ID: register_value = ID_VALUE;
      REG_VERSION: register_value = VERSION_VALUE;
      REG_CONTROL: begin
        register_value[CONTROL_GATE_ENABLE_BIT] = gate_enable;
        register_value[CONTROL_GATE_TEST_BIT]   = gate_test;
      end
      REG_STATUS: register_value = APB_DATA_W'(status_code);
      REG_SWEEP_INTERVAL: register_value = APB_DATA_W'(sweep_interval);
      REG_POOL_FREE: register_value = APB_DATA_W'(status.pool_free);
      REG_STREAM_COMMAND: begin
        register_value[COMMAND_STREAM_W-1:0] = result_command_stream;
        register_value[COMMAND_OP_LSB+:2] = result_command_op;
      end
      REG_STREAM_RATE_LO: register_value = stage_rate[RATE_LO_W-1:0];
      REG_STREAM_RATE_HI: register_value = APB_DATA_W'(stage_rate[RATE_W-1:RATE_LO_W]);
      REG_STREAM_BURST: register_value = APB_DATA_W'(stage_burst);
      REG_STREAM_CONFIG: begin
        register_value[CONFIG_GROUP_W-1:0] = stage_group;
        register_value[CONFIG_ENABLE_BIT] = stage_enable;
        register_value[CONFIG_CONFIGURED_BIT] = result_configured;
      end
      REG_STREAM_E2F_LO: register_value = result_e2f[31:0];
      REG_STREAM_E2F_HI: register_value = APB_DATA_W'(result_e2f[E2F_W-1:32]);
      REG_STREAM_BUCKET_LO: register_value = result_bucket[31:0];
      REG_STREAM_BUCKET_HI: register_value = APB_DATA_W'(result_bucket[TIME_W-1:32]);
      REG_STREAM_PASS: register_value = result_pass;
      REG_STREAM_DISCARD: register_value = result_discard;
      REG_COUNT_UNCONFIGURED: register_value = count_unconfigured;
      REG_COUNT_UNMAPPED: register_value = count_unmapped;
      REG_COUNT_ARRIVAL: register_value = count_arrival;
      REG_COUNT_POOL: register_value = count_pool;
      default: ;
    endcase
  end

  always_comb begin
    table_value = '0;
    if (read_mrt) table_value = APB_DATA_W'(mrt_read_value);
    if (read_qmap) begin
      table_value[QMAP_QUEUE_W-1:0] = QMAP_QUEUE_W'(qmap_queue[read_key]);
      table_value[QMAP_VALID_BIT]   = qmap_valid[read_key];
    end
    if (read_occupancy) table_value = APB_DATA_W'(status.occupancy_count);
    if (read_owner && owner_valid[read_queue]) begin
      table_value[0] = owner_class[read_queue];
      table_value[OWNER_INGRESS_LSB+:OWNER_PORT_W] = OWNER_PORT_W'(owner_ingress[read_queue]);
      table_value[OWNER_EGRESS_LSB+:OWNER_PORT_W] = OWNER_PORT_W'(owner_egress[read_queue]);
      table_value[OWNER_VALID_BIT] = 1'b1;
    end
  end

  // An address of a fixed register never reads a table
  assign read_value = read_table ? table_value : register_value;

  // Checks made in the setup cycle
  logic [COMMAND_STREAM_W-1:0] write_stream;
  logic [SWEEP_INTERVAL_W-1:0] write_interval_value;
  stream_op_e write_op;
  error_code_e access_error;
  logic write_command;
  logic write_qmap;
  logic write_accept;

  assign start = (state == APB_IDLE) && psel;
  assign write_stream = pwdata[COMMAND_STREAM_W-1:0];
  assign write_interval_value = pwdata[SWEEP_INTERVAL_W-1:0];
  assign write_op = stream_op_e'(pwdata[COMMAND_OP_LSB+:2]);
  assign write_command = pwrite && (paddr == REG_STREAM_COMMAND);
  assign write_qmap = pwrite && in_qmap;

  always_comb begin
    access_error = ERROR_NONE;
    if (!mapped || (pwrite && !writable)) begin
      access_error = ERROR_ADDRESS;
    end else if (pwrite && (pstrb != 4'b1111)) begin
      access_error = ERROR_STROBE;
    end else if (pwrite && in_mrt && (pwdata[APB_DATA_W-1:MRT_W] != '0)) begin
      access_error = ERROR_MRT_RANGE;
    end else if (pwrite && (paddr == REG_SWEEP_INTERVAL) && (write_interval_value != '0)
        && (write_interval_value < SWEEP_INTERVAL_MIN)) begin
      access_error = ERROR_SWEEP_RANGE;
    end else if (write_command) begin
      if (32'(write_stream) >= NUM_STREAMS) access_error = ERROR_STREAM_RANGE;
      else if (write_op == STREAM_OP_WRITE && stage_rate == '0) access_error = ERROR_RATE_ZERO;
      else if (write_op == STREAM_OP_WRITE && 32'(stage_group) >= NUM_GROUPS) begin
        access_error = ERROR_GROUP_RANGE;
      end
    end
  end

  assign write_accept = start && pwrite && (access_error == ERROR_NONE);
  assign e2f_start = write_accept && write_command && (write_op == STREAM_OP_WRITE);

  // Transfer sequencing
  apb_state_e state_next;
  logic respond;
  error_code_e respond_error;
  logic result_load;

  assign result_load = (state == APB_RESPONSE) && stream_cmd.response_valid;

  always_comb begin
    state_next = state;
    respond = 1'b0;
    respond_error = ERROR_NONE;
    unique case (state)
      APB_IDLE: begin
        if (start) begin
          if (access_error != ERROR_NONE) begin
            respond = 1'b1;
            respond_error = access_error;
          end else if (write_command) begin
            state_next = (write_op == STREAM_OP_WRITE) ? APB_MULTIPLY : APB_REQUEST;
          end else if (write_qmap) begin
            state_next = APB_QMAP_CHECK;
          end else begin
            respond = 1'b1;
          end
        end
      end
      APB_MULTIPLY: begin
        if (e2f_valid) begin
          if (e2f_over) begin
            respond = 1'b1;
            respond_error = ERROR_E2F_RANGE;
          end else begin
            state_next = APB_REQUEST;
          end
        end
      end
      APB_REQUEST: begin
        if (stream_cmd.request_ready) state_next = APB_RESPONSE;
      end
      APB_RESPONSE: begin
        if (stream_cmd.response_valid) begin
          respond = 1'b1;
          if ((command_op == STREAM_OP_ENABLE || command_op == STREAM_OP_DISABLE) &&
              !stream_cmd.response_configured) begin
            respond_error = ERROR_NOT_CONFIGURED;
          end
        end
      end
      APB_QMAP_CHECK: begin
        if (qmap_error != ERROR_NONE) begin
          respond = 1'b1;
          respond_error = qmap_error;
        end else begin
          state_next = APB_QMAP_SETTLE;
        end
      end
      APB_QMAP_SETTLE: begin
        if (settled_seen_low && status.lookups_settled) respond = 1'b1;
      end
      APB_RESPOND: state_next = APB_IDLE;
      default: state_next = APB_IDLE;
    endcase
    if (respond) state_next = APB_RESPOND;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= APB_IDLE;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      qmap_changed_q <= 1'b0;
      settled_seen_low <= 1'b0;
    end else begin
      state <= state_next;
      pready_q <= respond;
      pslverr_q <= respond && (respond_error != ERROR_NONE);
      qmap_changed_q <= (state == APB_QMAP_CHECK) && (state_next == APB_QMAP_SETTLE);
      if (state != APB_QMAP_SETTLE) settled_seen_low <= 1'b0;
      else if (!status.lookups_settled) settled_seen_low <= 1'b1;
    end
  end

  // A read answers in the access cycle that follows its setup cycle. Refused reads
  // answer too, with the zero that an unmapped address reads as.
  always_ff @(posedge clk) begin
    if (!rst_n) read_answer <= 1'b0;
    else read_answer <= start && !pwrite;
  end

  // Nothing answers while in reset
  assign pready  = pready_q & rst_n;
  assign pslverr = pslverr_q & rst_n;
  assign prdata  = read_answer ? read_value : '0;

  // Settings and STATUS
  logic write_control;
  logic write_status;
  logic write_interval;
  logic record_error;
  logic settings_load;
  logic settings_clk;

  assign write_control  = write_accept && (paddr == REG_CONTROL);
  assign write_status   = write_accept && (paddr == REG_STATUS);
  assign write_interval = write_accept && (paddr == REG_SWEEP_INTERVAL);
  assign record_error   = respond && (respond_error != ERROR_NONE);
  assign settings_load  = write_control | write_status | write_interval | record_error;

  nat_clock_gate #(
      .FLOPS(2 + SWEEP_INTERVAL_W + STATUS_CODE_W)
  ) u_settings_gate (
      .clk(clk),
      .enable(settings_load | !rst_n),
      .force_on(power.gate_force),
      .gated_clk(settings_clk)
  );

  always_ff @(posedge settings_clk) begin
    if (!rst_n) begin
      gate_enable <= 1'b1;
      gate_test <= 1'b0;
      sweep_interval <= SWEEP_INTERVAL_RESET;
      status_code <= '0;
    end else begin
      if (write_control) begin
        gate_enable <= pwdata[CONTROL_GATE_ENABLE_BIT];
        gate_test   <= pwdata[CONTROL_GATE_TEST_BIT];
      end
      if (write_interval) sweep_interval <= write_interval_value;
      if (write_status) status_code <= '0;
      else if (record_error) status_code <= STATUS_CODE_W'(respond_error);
    end
  end

  assign power.gate_enable = gate_enable;
  assign power.gate_test = gate_test;
  assign power.sweep_interval = sweep_interval;

  // Stream staging: written by software, reloaded by a READ
  logic write_rate_lo;
  logic write_rate_hi;
  logic write_burst;
  logic write_config;
  logic read_done;
  logic stage_load;
  logic stage_clk;

  assign write_rate_lo = write_accept && (paddr == REG_STREAM_RATE_LO);
  assign write_rate_hi = write_accept && (paddr == REG_STREAM_RATE_HI);
  assign write_burst = write_accept && (paddr == REG_STREAM_BURST);
  assign write_config = write_accept && (paddr == REG_STREAM_CONFIG);
  assign read_done = result_load && (command_op == STREAM_OP_READ);
  assign stage_load = write_rate_lo | write_rate_hi | write_burst | write_config | read_done;

  nat_clock_gate #(
      .FLOPS(RATE_W + BURST_W + CONFIG_GROUP_W + 1)
  ) u_stage_gate (
      .clk(clk),
      .enable(stage_load | !rst_n),
      .force_on(power.gate_force),
      .gated_clk(stage_clk)
  );

  always_ff @(posedge stage_clk) begin
    if (!rst_n) begin
      stage_rate   <= '0;
      stage_burst  <= '0;
      stage_group  <= '0;
      stage_enable <= 1'b0;
    end else if (read_done) begin
      stage_rate   <= stream_cmd.response_rate;
      stage_burst  <= stream_cmd.response_burst;
      stage_group  <= CONFIG_GROUP_W'(stream_cmd.response_group);
      stage_enable <= stream_cmd.response_enable;
    end else begin
      if (write_rate_lo) stage_rate[RATE_LO_W-1:0] <= pwdata;
      if (write_rate_hi) stage_rate[RATE_W-1:RATE_LO_W] <= pwdata[RATE_HI_W-1:0];
      if (write_burst) stage_burst <= pwdata[BURST_W-1:0];
      if (write_config) begin
        stage_group  <= pwdata[CONFIG_GROUP_W-1:0];
        stage_enable <= pwdata[CONFIG_ENABLE_BIT];
      end
    end
  end

  // Results of the last command: the whole row on READ, e2f on WRITE. The
  // command word reads back only once its command has been accepted, because a
  // refused access changes nothing but STATUS.
  logic result_clk;

  nat_clock_gate #(
      .FLOPS(COMMAND_STREAM_W + 2 + 1 + E2F_W + TIME_W + 2 * COUNTER_W)
  ) u_result_gate (
      .clk(clk),
      .enable(result_load | !rst_n),
      .force_on(power.gate_force),
      .gated_clk(result_clk)
  );

  always_ff @(posedge result_clk) begin
    if (!rst_n) begin
      result_command_stream <= '0;
      result_command_op <= STREAM_OP_READ;
      result_configured <= 1'b0;
      result_e2f <= '0;
      result_bucket <= '0;
      result_pass <= '0;
      result_discard <= '0;
    end else if (result_load) begin
      if (respond_error == ERROR_NONE) begin
        result_command_stream <= command_stream;
        result_command_op <= command_op;
      end
      result_configured <= stream_cmd.response_configured;
      if (command_op == STREAM_OP_WRITE) result_e2f <= e2f_value;
      if (command_op == STREAM_OP_READ) begin
        result_e2f <= stream_cmd.response_e2f;
        result_bucket <= stream_cmd.response_bucket;
        result_pass <= stream_cmd.response_pass;
        result_discard <= stream_cmd.response_discard;
      end
    end
  end

  // Command and queue map write capture
  logic capture_command;
  logic capture_qmap;
  logic capture_clk;

  assign capture_command = write_accept && write_command;
  assign capture_qmap = write_accept && write_qmap;

  nat_clock_gate #(
      .FLOPS(COMMAND_STREAM_W + 2 + KEY_W + 1 + QMAP_QUEUE_W)
  ) u_capture_gate (
      .clk(clk),
      .enable(capture_command | capture_qmap | !rst_n),
      .force_on(power.gate_force),
      .gated_clk(capture_clk)
  );

  always_ff @(posedge capture_clk) begin
    if (!rst_n) begin
      command_stream <= '0;
      command_op <= STREAM_OP_READ;
      qmap_write_key <= '0;
      qmap_write_valid <= 1'b0;
      qmap_write_queue <= '0;
    end else begin
      if (capture_command) begin
        command_stream <= write_stream;
        command_op <= write_op;
      end
      if (capture_qmap) begin
        qmap_write_key   <= table_key;
        qmap_write_valid <= pwdata[QMAP_VALID_BIT];
        qmap_write_queue <= pwdata[QMAP_QUEUE_W-1:0];
      end
    end
  end

  // Requests to the scheduler
  assign stream_cmd.request_valid = (state == APB_REQUEST) && rst_n;
  assign stream_cmd.request_op = command_op;
  assign stream_cmd.request_stream = STREAM_W'(command_stream);
  assign stream_cmd.request_rate = stage_rate;
  assign stream_cmd.request_burst = stage_burst;
  assign stream_cmd.request_e2f = e2f_value;
  assign stream_cmd.request_group = GROUP_W'(stage_group);
  assign stream_cmd.request_enable = stage_enable;

  nat_regs_e2f u_e2f (
      .clk(clk),
      .rst_n(rst_n),
      .gate_force(power.gate_force),
      .start(e2f_start),
      .burst(stage_burst),
      .rate(stage_rate),
      .result_valid(e2f_valid),
      .e2f(e2f_value),
      .over_range(e2f_over)
  );

  // Group table
  nat_regs_mrt #(
      .NUM_GROUPS(NUM_GROUPS)
  ) u_mrt (
      .clk(clk),
      .rst_n(rst_n),
      .gate_force(power.gate_force),
      .write_valid(write_accept && in_mrt),
      .write_group(table_group),
      .write_value(pwdata[MRT_W-1:0]),
      .read_group(read_group),
      .read_value(mrt_read_value),
      .lookup_group(tables.mrt_group),
      .lookup_value(tables.mrt_value)
  );

  // Queue map and owners
  nat_regs_qmap #(
      .NUM_PORTS(NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT)
  ) u_qmap (
      .clk(clk),
      .rst_n(rst_n),
      .gate_force(power.gate_force),
      .write_valid(state == APB_QMAP_CHECK),
      .write_key(qmap_write_key),
      .write_entry_valid(qmap_write_valid),
      .write_queue(qmap_write_queue),
      .write_error(qmap_error),
      .lookup_egress(tables.qmap_egress),
      .lookup_ingress(tables.qmap_ingress),
      .lookup_class(tables.qmap_class),
      .lookup_hit(tables.qmap_hit),
      .lookup_queue(tables.qmap_queue),
      .qmap_valid(qmap_valid),
      .qmap_queue(qmap_queue),
      .owner_valid(owner_valid),
      .owner_egress(owner_egress),
      .owner_ingress(owner_ingress),
      .owner_class(owner_class),
      .queue_class(tables.queue_class)
  );

  assign status.qmap_changed = qmap_changed_q & rst_n;

  // Global counters
  nat_regs_counter u_count_unconfigured (
      .clk(clk),
      .rst_n(rst_n),
      .gate_force(power.gate_force),
      .event_pulse(status.count_unconfigured),
      .count(count_unconfigured)
  );

  nat_regs_counter u_count_unmapped (
      .clk(clk),
      .rst_n(rst_n),
      .gate_force(power.gate_force),
      .event_pulse(status.count_unmapped),
      .count(count_unmapped)
  );

  nat_regs_counter u_count_arrival (
      .clk(clk),
      .rst_n(rst_n),
      .gate_force(power.gate_force),
      .event_pulse(status.count_arrival),
      .count(count_arrival)
  );

  nat_regs_counter u_count_pool (
      .clk(clk),
      .rst_n(rst_n),
      .gate_force(power.gate_force),
      .event_pulse(status.count_pool),
      .count(count_pool)
  );

endmodule
