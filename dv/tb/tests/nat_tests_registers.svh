// Tests of the registers area, included in nat_tb

// Register table at the release size, written from the interface specification
typedef struct {
  bit [APB_ADDR_W-1:0] address;
  string name;
  bit read_only;
  bit [31:0] reset_value;
  bit [31:0] write_mask;
} register_entry_t;

function automatic void register_table(ref register_entry_t table_rows[$]);
  table_rows = '{
      '{12'h000, "ID", 1'b1, 32'h4E41_5453, 32'h0},
      '{12'h004, "VERSION", 1'b1, 32'h0001_0000, 32'h0},
      '{12'h008, "CONTROL", 1'b0, 32'h0000_0001, 32'h0000_0003},
      '{12'h00C, "STATUS", 1'b0, 32'h0, 32'h0},
      '{12'h010, "SWEEP_INTERVAL", 1'b0, 32'h0000_0400, 32'h000F_FFFF},
      '{12'h014, "POOL_FREE", 1'b1, 32'h0000_1000, 32'h0},
      '{12'h020, "STREAM_COMMAND", 1'b0, 32'h0, 32'h0003_03FF},
      '{12'h024, "STREAM_RATE_LO", 1'b0, 32'h0, 32'hFFFF_FFFF},
      '{12'h028, "STREAM_RATE_HI", 1'b0, 32'h0, 32'h0000_003F},
      '{12'h02C, "STREAM_BURST", 1'b0, 32'h0, 32'h00FF_FFFF},
      '{12'h030, "STREAM_CONFIG", 1'b0, 32'h0, 32'h0001_007F},
      '{12'h034, "STREAM_E2F_LO", 1'b1, 32'h0, 32'h0},
      '{12'h038, "STREAM_E2F_HI", 1'b1, 32'h0, 32'h0},
      '{12'h03C, "STREAM_BUCKET_LO", 1'b1, 32'h0, 32'h0},
      '{12'h040, "STREAM_BUCKET_HI", 1'b1, 32'h0, 32'h0},
      '{12'h044, "STREAM_PASS", 1'b1, 32'h0, 32'h0},
      '{12'h048, "STREAM_DISCARD", 1'b1, 32'h0, 32'h0},
      '{12'h060, "COUNT_UNCONFIGURED", 1'b1, 32'h0, 32'h0},
      '{12'h064, "COUNT_UNMAPPED", 1'b1, 32'h0, 32'h0},
      '{12'h068, "COUNT_ARRIVAL", 1'b1, 32'h0, 32'h0},
      '{12'h06C, "COUNT_POOL", 1'b1, 32'h0, 32'h0}
  };
endfunction

// Table windows: base, entries at the release size, read-only
typedef struct {
  bit [APB_ADDR_W-1:0] base;
  string name;
  int unsigned entries;
  bit read_only;
} register_window_t;

function automatic void register_windows(ref register_window_t windows[$]);
  windows = '{
      '{12'h400, "GROUP_MRT", 128, 1'b0},
      '{12'h600, "QMAP", 128, 1'b0},
      '{12'h800, "QUEUE_OCCUPANCY", 128, 1'b1},
      '{12'hA00, "QUEUE_OWNER", 128, 1'b1}
  };
endfunction

// Addresses outside the map: gaps, the top of the space and unaligned offsets
function automatic void unmapped_addresses(ref bit [APB_ADDR_W-1:0] addresses[$]);
  addresses = '{
      12'h018, 12'h01C, 12'h04C, 12'h050, 12'h05C, 12'h070, 12'h0FC, 12'h100, 12'h200, 12'h3FC,
      12'hC00, 12'hD04, 12'hFFC, 12'h001, 12'h002, 12'h003, 12'h009, 12'h00E, 12'h023, 12'h402,
      12'h601, 12'h803, 12'hA02, 12'hFFF
  };
endfunction

// APB transfer with every control field chosen by the test (the bench master ties pstrb to
// zero on reads and picks pprot itself)
task automatic register_transfer(bit write, bit [APB_ADDR_W-1:0] address, bit [31:0] data,
                                 bit [3:0] strobe, bit [2:0] protection,
                                 output bit [31:0] read_data, output bit error);
  #1;
  apb.paddr = address;
  apb.pwrite = write;
  apb.pwdata = data;
  apb.pstrb = strobe;
  apb.pprot = protection;
  apb.psel = 1'b1;
  apb.penable = 1'b0;
  @(posedge clk);
  #1 apb.penable = 1'b1;
  do @(posedge clk); while (!pready);
  read_data = prdata;
  error = pslverr;
  #1;
  apb.psel = 1'b0;
  apb.penable = 1'b0;
endtask

task automatic expect_read(bit [APB_ADDR_W-1:0] address, bit [31:0] expected, string what);
  bit [31:0] data;
  bit error;
  apb_read(address, data, error);
  if (error || data !== expected)
    tb_error($sformatf(
             "%s: read %h gives %h error %b, expected %h", what, address, data, error, expected));
endtask

// Refused write: pslverr, the code in STATUS (cleared after)
task automatic expect_refused_write(bit [APB_ADDR_W-1:0] address, bit [31:0] data,
                                    bit [3:0] strobe, bit [7:0] code, string what);
  bit [31:0] ignored;
  bit error;
  register_transfer(1'b1, address, data, strobe, 3'(rng.next()), ignored, error);
  if (!error) tb_error($sformatf("%s: write %h of %h accepted", what, address, data));
  expect_status(code, what);
endtask

// Second instance at the first formal size, where every range refusal can be reached
localparam int unsigned SMALL_PORTS = 2;
localparam int unsigned SMALL_QUEUES_PER_PORT = 2;
localparam int unsigned SMALL_STREAMS = 4;
localparam int unsigned SMALL_GROUPS = 2;
localparam int unsigned SMALL_DESCRIPTORS = 16;
localparam int unsigned SMALL_OFFERS = SMALL_PORTS * NUM_CLASSES;
localparam int unsigned SMALL_PORT_W = width_of(SMALL_PORTS);
localparam int unsigned SMALL_STREAM_W = width_of(SMALL_STREAMS);

// Held in reset unless a test uses it
logic small_rst_n = 1'b0;
logic [APB_ADDR_W-1:0] small_paddr = '0;
logic small_psel = 1'b0;
logic small_penable = 1'b0;
logic small_pwrite = 1'b0;
logic [APB_DATA_W-1:0] small_pwdata = '0;
logic [3:0] small_pstrb = '0;
logic [APB_DATA_W-1:0] small_prdata;
logic small_pready;
logic small_pslverr;
logic small_in_ready;
logic [SMALL_OFFERS-1:0] small_offer_valid;
logic [SMALL_OFFERS*BUFFER_W-1:0] small_offer_buffer;
logic [SMALL_OFFERS*LENGTH_W-1:0] small_offer_length;
logic [SMALL_OFFERS*SMALL_STREAM_W-1:0] small_offer_stream;
logic [SMALL_OFFERS*TIME_W-1:0] small_offer_eligibility_time;
logic small_release_valid;
buffer_t small_release_buffer;
nat_model small_model;

nat_ats #(
    .NUM_PORTS(SMALL_PORTS),
    .QUEUES_PER_PORT(SMALL_QUEUES_PER_PORT),
    .NUM_STREAMS(SMALL_STREAMS),
    .NUM_GROUPS(SMALL_GROUPS),
    .NUM_DESCRIPTORS(SMALL_DESCRIPTORS)
) small_dut (
    .clk(clk),
    .rst_n(small_rst_n),
    .local_time(local_time),
    .paddr(small_paddr),
    .psel(small_psel),
    .penable(small_penable),
    .pwrite(small_pwrite),
    .pwdata(small_pwdata),
    .pstrb(small_pstrb),
    .pprot(3'b000),
    .prdata(small_prdata),
    .pready(small_pready),
    .pslverr(small_pslverr),
    .in_valid(1'b0),
    .in_ready(small_in_ready),
    .in_buffer('0),
    .in_length('0),
    .in_stream('0),
    .in_ingress_port('0),
    .in_egress_port('0),
    .in_class(1'b0),
    .in_arrival_time('0),
    .offer_valid(small_offer_valid),
    .offer_ready('0),
    .offer_buffer(small_offer_buffer),
    .offer_length(small_offer_length),
    .offer_stream(small_offer_stream),
    .offer_eligibility_time(small_offer_eligibility_time),
    .release_valid(small_release_valid),
    .release_ready(1'b1),
    .release_buffer(small_release_buffer)
);

// Small-instance access, checked against a model of the same size
task automatic small_transfer(bit write, bit [APB_ADDR_W-1:0] address, bit [31:0] data,
                              output bit [31:0] read_data, output bit error);
  bit expect_error;
  bit [31:0] expect_data;
  bit known;
  int unsigned waited = 0;
  bit ready_seen;
  #1;
  small_paddr = address;
  small_pwrite = write;
  small_pwdata = data;
  small_pstrb = write ? 4'hF : 4'h0;
  small_psel = 1'b1;
  small_penable = 1'b0;
  @(posedge clk);
  #1 small_penable = 1'b1;
  do begin
    @(posedge clk);
    waited++;
  end while (!small_pready && waited < 1000);
  read_data = small_prdata;
  error = small_pslverr;
  ready_seen = small_pready;
  #1;
  small_psel = 1'b0;
  small_penable = 1'b0;
  if (!ready_seen) begin
    tb_error($sformatf("small instance: access to %h never completed", address));
    return;
  end
  small_model.apb(write, address, data, write ? 4'hF : 4'h0, now_ext, expect_error, expect_data,
                  known);
  if (error !== expect_error)
    tb_error($sformatf(
             "small instance: %s %h data %h: pslverr %b, model expects %b",
             write ? "write" : "read",
             address,
             data,
             error,
             expect_error
             ));
  if (!write && known && read_data !== expect_data)
    tb_error($sformatf(
             "small instance: read %h gives %h, model expects %h", address, read_data,
             expect_data));
endtask

task automatic small_expect_status(bit [7:0] code, string what);
  bit [31:0] data;
  bit error;
  small_transfer(1'b0, REG_STATUS, 0, data, error);
  if (data[7:0] != code)
    tb_error($sformatf("small instance, %s: status %0d, expected %0d", what, data[7:0], code));
  small_transfer(1'b1, REG_STATUS, 0, data, error);
endtask

task automatic small_refused(bit write, bit [APB_ADDR_W-1:0] address, bit [31:0] data,
                             bit [7:0] code, string what);
  bit [31:0] read_data;
  bit error;
  small_transfer(write, address, data, read_data, error);
  if (!error) tb_error($sformatf("small instance, %s: accepted", what));
  small_expect_status(code, what);
endtask

task automatic small_stream_write(int unsigned stream, longint unsigned ns_per_bit,
                                  int unsigned burst, int unsigned group, bit [7:0] code,
                                  string what);
  bit [31:0] data;
  bit error;
  small_transfer(1'b1, REG_STREAM_RATE_LO, ns_per_bit[31:0], data, error);
  small_transfer(1'b1, REG_STREAM_RATE_HI, 32'(ns_per_bit[37:32]), data, error);
  small_transfer(1'b1, REG_STREAM_BURST, burst, data, error);
  small_transfer(1'b1, REG_STREAM_CONFIG, (32'd1 << CONFIG_ENABLE_BIT) | group, data, error);
  small_transfer(1'b1, REG_STREAM_COMMAND, (32'(STREAM_OP_WRITE) << COMMAND_OP_LSB) | stream, data,
                 error);
  if (error != (code != ERROR_NONE))
    tb_error($sformatf("small instance, %s: pslverr %b", what, error));
  small_expect_status(code, what);
endtask

// Every register at its reset value, then its access type
task automatic test_register_reset_values();
  register_entry_t rows[$];
  register_window_t windows[$];
  bit [APB_ADDR_W-1:0] unmapped[$];
  bit [3:0] partial_strobes[5] = '{4'b0000, 4'b0001, 4'b0111, 4'b1110, 4'b1000};
  bit [31:0] data;
  bit [31:0] other;
  bit error;
  bit [31:0] pass;
  bit [31:0] discard;
  bit [31:0] config_value;
  bit [47:0] bucket;

  register_table(rows);
  register_windows(windows);
  unmapped_addresses(unmapped);

  // Reset values, read with pprot and pstrb at both extremes
  foreach (rows[i]) begin
    register_transfer(1'b0, rows[i].address, 0, 4'b0000, 3'b000, data, error);
    register_transfer(1'b0, rows[i].address, 32'hFFFF_FFFF, 4'b1111, 3'b111, other, error);
    if (error || data !== rows[i].reset_value || other !== rows[i].reset_value)
      tb_error($sformatf(
               "%s after reset reads %h and %h, expected %h", rows[i].name, data, other,
               rows[i].reset_value));
  end
  foreach (windows[w]) begin
    for (int unsigned k = 0; k < windows[w].entries; k++) begin
      expect_read(windows[w].base + 12'(4 * k), 32'h0, $sformatf("%s %0d after reset",
                                                               windows[w].name, k));
    end
  end
  expect_status(ERROR_NONE, "status after the reset-value reads");

  // Addresses outside the map read zero and refuse writes, whatever the strobes
  foreach (unmapped[i]) begin
    register_transfer(1'b0, unmapped[i], 0, 4'(rng.next()), 3'(rng.next()), data, error);
    if (!error || data !== 0)
      tb_error($sformatf("unmapped read of %h gives %h error %b", unmapped[i], data, error));
    expect_status(ERROR_ADDRESS, $sformatf("unmapped read of %h", unmapped[i]));
    expect_refused_write(unmapped[i], 32'hFFFF_FFFF, 4'b1111, ERROR_ADDRESS,
                         $sformatf("unmapped write of %h", unmapped[i]));
    expect_refused_write(unmapped[i], 32'h1, 4'b0011, ERROR_ADDRESS,
                         $sformatf("unmapped write of %h with a partial strobe", unmapped[i]));
  end

  // Read-only registers refuse writes, before the strobe check, and keep their value
  foreach (rows[i]) begin
    if (!rows[i].read_only) continue;
    expect_refused_write(rows[i].address, ~rows[i].reset_value, 4'b1111, ERROR_ADDRESS,
                         $sformatf("write to %s", rows[i].name));
    expect_refused_write(rows[i].address, 32'h1, 4'b0001, ERROR_ADDRESS,
                         $sformatf("partial write to %s", rows[i].name));
    expect_read(rows[i].address, rows[i].reset_value, $sformatf("%s after refused writes",
                                                               rows[i].name));
  end
  foreach (windows[w]) begin
    if (!windows[w].read_only) continue;
    for (int k = 0; k < 4; k++) begin
      int unsigned entry;
      entry = (k < 2) ? k : windows[w].entries - 4 + k;
      expect_refused_write(windows[w].base + 12'(4 * entry), 32'h8000_0001, 4'b1111,
                           ERROR_ADDRESS, $sformatf("write to %s %0d", windows[w].name, entry));
      expect_read(windows[w].base + 12'(4 * entry), 32'h0, $sformatf("%s %0d after a write",
                                                                    windows[w].name, entry));
    end
  end

  // Partial strobes on read-write registers are refused and change nothing
  foreach (rows[i]) begin
    if (rows[i].read_only) continue;
    foreach (partial_strobes[s]) begin
      expect_refused_write(rows[i].address, 32'hFFFF_FFFF, partial_strobes[s], ERROR_STROBE,
                           $sformatf("%s with pstrb %b", rows[i].name, partial_strobes[s]));
    end
    expect_read(rows[i].address, rows[i].reset_value, $sformatf("%s after partial writes",
                                                               rows[i].name));
  end
  foreach (partial_strobes[s]) begin
    expect_refused_write(REG_GROUP_MRT_BASE + 12'(4 * 9), 32'h0000_0FFF, partial_strobes[s],
                         ERROR_STROBE, "group write with a partial strobe");
    expect_refused_write(REG_QMAP_BASE + 12'(4 * key_of(2, 1, 1)), 32'h8000_0023,
                         partial_strobes[s], ERROR_STROBE, "qmap write with a partial strobe");
  end
  expect_read(REG_GROUP_MRT_BASE + 12'(4 * 9), 0, "group 9 after partial writes");
  expect_read(REG_QMAP_BASE + 12'(4 * key_of(2, 1, 1)), 0, "qmap after partial writes");
  expect_read(REG_QUEUE_OWNER_BASE + 12'(4 * 35), 0, "owner of queue 35 after partial writes");

  // A refused write to STATUS does not clear it
  apb_read(12'h0F0, data, error);
  register_transfer(1'b1, REG_STATUS, 0, 4'b0111, 3'b101, data, error);
  if (!error) tb_error("partial write to STATUS accepted");
  expect_status(ERROR_STROBE, "partial write to STATUS");

  // Writable bits: all ones read back through the field mask, with pprot at random
  register_transfer(1'b1, REG_STREAM_COMMAND, 32'hFFFC_FFFF, 4'b1111, 3'b111, data, error);
  if (error) tb_error("READ command with reserved bits set refused");
  expect_read(REG_STREAM_COMMAND, 32'h0000_03FF, "STREAM_COMMAND with reserved bits written");
  foreach (rows[i]) begin
    if (rows[i].read_only || rows[i].address == REG_STATUS ||
        rows[i].address == REG_STREAM_COMMAND)
      continue;
    register_transfer(1'b1, rows[i].address, 32'hFFFF_FFFF, 4'b1111, 3'(rng.next()), data, error);
    if (error) tb_error($sformatf("write of all ones to %s refused", rows[i].name));
    expect_read(rows[i].address, rows[i].write_mask, $sformatf("%s written with all ones",
                                                               rows[i].name));
    register_transfer(1'b1, rows[i].address, 32'h0, 4'b1111, 3'(rng.next()), data, error);
    expect_read(rows[i].address, 32'h0, $sformatf("%s written with zero", rows[i].name));
    register_transfer(1'b1, rows[i].address, rows[i].reset_value, 4'b1111, 3'(rng.next()), data,
                      error);
  end
  register_transfer(1'b1, REG_GROUP_MRT_BASE + 12'(4 * 127), 32'h0FFF_FFFF, 4'b1111, 3'b111, data,
                    error);
  expect_read(REG_GROUP_MRT_BASE + 12'(4 * 127), 32'h0FFF_FFFF, "group 127 with every mrt bit");
  register_transfer(1'b1, REG_GROUP_MRT_BASE + 12'(4 * 127), 32'h0, 4'b1111, 3'b010, data, error);
  register_transfer(1'b1, REG_QMAP_BASE + 12'(4 * key_of(2, 1, 1)), 32'hFFFF_FFA3, 4'b1111,
                    3'b111, data, error);
  if (error) tb_error("qmap write with reserved bits set refused");
  expect_read(REG_QMAP_BASE + 12'(4 * key_of(2, 1, 1)), 32'h8000_0023,
              "qmap entry with reserved bits written");
  expect_read(REG_QUEUE_OWNER_BASE + 12'(4 * 35), 32'h8000_0211, "owner of queue 35");
  register_transfer(1'b1, REG_QMAP_BASE + 12'(4 * key_of(2, 1, 1)), 32'h0, 4'b1111, 3'b001, data,
                    error);
  apb_read(REG_QMAP_BASE + 12'(4 * key_of(2, 1, 1)), data, error);
  if (data[QMAP_VALID_BIT]) tb_error("qmap entry still valid after a clear");
  expect_read(REG_QUEUE_OWNER_BASE + 12'(4 * 35), 32'h0, "owner of queue 35 after the clear");

  // Every stream row reads as zero until written, whatever the RAM held
  for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
    stream_read(s, pass, discard, config_value, bucket);
    if (pass != 0 || discard != 0 || config_value != 0 || bucket != 0)
      tb_error($sformatf(
               "unconfigured stream %0d reads pass %h discard %h config %h bucket %h",
               s,
               pass,
               discard,
               config_value,
               bucket
               ));
    if (s % 97 == 0) begin
      expect_read(REG_STREAM_RATE_LO, 0, $sformatf("rate of unconfigured stream %0d", s));
      expect_read(REG_STREAM_RATE_HI, 0, $sformatf("rate of unconfigured stream %0d", s));
      expect_read(REG_STREAM_BURST, 0, $sformatf("burst of unconfigured stream %0d", s));
      expect_read(REG_STREAM_E2F_LO, 0, $sformatf("e2f of unconfigured stream %0d", s));
      expect_read(REG_STREAM_E2F_HI, 0, $sformatf("e2f of unconfigured stream %0d", s));
    end
  end
  expect_status(ERROR_NONE, "status at the end");
  expect_read(REG_POOL_FREE, NUM_DESCRIPTORS, "POOL_FREE at the end");
endtask

// Qmap entries and owner records that a refused write must leave alone
task automatic qmap_snapshot(ref int unsigned keys[$], ref int unsigned queues[$],
                             output bit [31:0] values[$]);
  bit [31:0] data;
  bit error;
  values.delete();
  foreach (keys[i]) begin
    apb_read(REG_QMAP_BASE + 12'(4 * keys[i]), data, error);
    values.push_back(data[QMAP_VALID_BIT] ? data : 32'h0);
  end
  foreach (queues[i]) begin
    apb_read(REG_QUEUE_OWNER_BASE + 12'(4 * queues[i]), data, error);
    values.push_back(data);
  end
endtask

task automatic qmap_refused(int unsigned egress, int unsigned ingress, bit cls,
                            int unsigned queue, bit [7:0] code, string what,
                            ref int unsigned keys[$], ref int unsigned queues[$]);
  bit [31:0] old_values[$];
  bit [31:0] new_values[$];
  qmap_snapshot(keys, queues, old_values);
  qmap(egress, ingress, cls, queue, 1'b0);
  expect_status(code, what);
  qmap_snapshot(keys, queues, new_values);
  foreach (old_values[i])
    if (new_values[i] != old_values[i])
      tb_error($sformatf("%s: table word %0d changed from %h to %h", what, i, old_values[i],
                         new_values[i]));
endtask

// Stream row and every staging and result register
task automatic stream_snapshot(output bit [31:0] values[$]);
  bit [APB_ADDR_W-1:0] addresses[12] = '{
      REG_STREAM_COMMAND,
      REG_STREAM_RATE_LO,
      REG_STREAM_RATE_HI,
      REG_STREAM_BURST,
      REG_STREAM_CONFIG,
      REG_STREAM_E2F_LO,
      REG_STREAM_E2F_HI,
      REG_STREAM_BUCKET_LO,
      REG_STREAM_BUCKET_HI,
      REG_STREAM_PASS,
      REG_STREAM_DISCARD,
      REG_STATUS
  };
  bit [31:0] data;
  bit error;
  values.delete();
  foreach (addresses[i]) begin
    apb_read(addresses[i], data, error);
    values.push_back(data);
  end
endtask

// Word 11 is STATUS, words 7 and 8 the bucket, which a sweep may move on a configured row
task automatic compare_snapshots(ref bit [31:0] old_values[$], ref bit [31:0] new_values[$],
                                 input string what, input bit skip_bucket = 1'b0);
  for (int i = 0; i < 11; i++)
    if (!(skip_bucket && (i == 7 || i == 8)) && new_values[i] != old_values[i])
      tb_error($sformatf("%s: register %0d changed from %h to %h", what, i, old_values[i],
                         new_values[i]));
endtask

// Stream WRITE from raw register values, refused with the given code
task automatic stream_write_refused(int unsigned stream, longint unsigned ns_per_bit,
                                    int unsigned burst, int unsigned group, bit [7:0] code,
                                    string what);
  bit [31:0] staged[$];
  bit [31:0] new_values[$];
  bit [31:0] row_before[$];
  bit [31:0] row_after[$];
  bit [31:0] data;
  bit error;

  stream_op(stream, STREAM_OP_READ);
  stream_snapshot(row_before);
  apb_write(REG_STREAM_RATE_LO, ns_per_bit[31:0], error);
  apb_write(REG_STREAM_RATE_HI, 32'(ns_per_bit[37:32]), error);
  apb_write(REG_STREAM_BURST, burst, error);
  apb_write(REG_STREAM_CONFIG, (32'd1 << CONFIG_ENABLE_BIT) | group, error);
  stream_snapshot(staged);
  apb_write(REG_STREAM_COMMAND, (32'(STREAM_OP_WRITE) << COMMAND_OP_LSB) | stream, error);
  if (!error) tb_error($sformatf("%s: WRITE accepted", what));
  stream_snapshot(new_values);
  compare_snapshots(staged, new_values, $sformatf("%s, staging and results", what));
  expect_status(code, what);

  // The row itself is unchanged
  stream_op(stream, STREAM_OP_READ);
  stream_snapshot(row_after);
  compare_snapshots(row_before, row_after, $sformatf("%s, stream row", what), 1'b1);
endtask

task automatic test_refusals();
  int unsigned keys[$];
  int unsigned queues[$];
  bit [31:0] old_values[$];
  bit [31:0] new_values[$];
  bit [31:0] data;
  bit error;
  bit [31:0] mrt_values[6] = '{
      32'h1000_0000, 32'h2000_0000, 32'h4000_0000, 32'h8000_0000, 32'hFFFF_FFFF, 32'h1000_0001
  };
  bit [31:0] sweep_values[6] = '{1, 2, 8, 15, 32'h0010_0001, 32'hFFF0_000F};
  bit [31:0] sweep_accepted[5] = '{0, 32'h0010_0000, 17, 32'hFFFF_FFFF, 32'h0000_0400};

  // Allocation rule: one key per queue, so no two ingress ports and no two classes share one
  keys = '{key_of(3, 5, 1), key_of(3, 4, 1), key_of(3, 5, 0), key_of(4, 5, 1), key_of(3, 6, 1)};
  queues = '{57, 50, 51, 70};
  qmap(3, 5, 1, 57);
  qmap_refused(3, 4, 1, 57, ERROR_QMAP_OWNED, "second ingress port on queue 57", keys, queues);
  qmap_refused(3, 5, 0, 57, ERROR_QMAP_OWNED, "second class on queue 57", keys, queues);
  qmap_refused(4, 5, 1, 57, ERROR_QMAP_PORT, "queue 57 for egress port 4", keys, queues);
  qmap_refused(3, 5, 1, 70, ERROR_QMAP_PORT, "remap to a queue of port 4", keys, queues);
  qmap(3, 4, 1, 50);
  qmap_refused(3, 5, 1, 50, ERROR_QMAP_OWNED, "remap to a queue owned by another ingress",
               keys, queues);
  qmap_refused(3, 4, 0, 50, ERROR_QMAP_OWNED, "class 0 onto the class 1 queue 50", keys, queues);

  // Accepted cases around the refusals
  qmap(3, 5, 1, 57);
  expect_status(ERROR_NONE, "same key and queue again");
  expect_read(REG_QUEUE_OWNER_BASE + 12'(4 * 57), 32'h8000_0351, "owner of queue 57");
  qmap(3, 4, 1, 51);
  expect_read(REG_QUEUE_OWNER_BASE + 12'(4 * 50), 32'h0, "queue 50 after its key moved");
  expect_read(REG_QUEUE_OWNER_BASE + 12'(4 * 51), 32'h8000_0341, "owner of queue 51");
  qmap(3, 5, 0, 50);
  expect_read(REG_QUEUE_OWNER_BASE + 12'(4 * 50), 32'h8000_0350, "owner of queue 50");
  apb_write(REG_QMAP_BASE + 12'(4 * key_of(3, 5, 0)), 32'h0000_007F, error);
  if (error) tb_error("qmap clear with a queue field of 127 refused");
  expect_read(REG_QUEUE_OWNER_BASE + 12'(4 * 50), 32'h0, "queue 50 after the clear");
  qmap(3, 6, 1, 50);
  expect_status(ERROR_NONE, "accepted qmap writes");

  // Group mrt range
  group_set(5, 1234);
  foreach (mrt_values[i]) begin
    apb_write(REG_GROUP_MRT_BASE + 12'(4 * 5), mrt_values[i], error);
    if (!error) tb_error($sformatf("mrt %h accepted", mrt_values[i]));
    expect_status(ERROR_MRT_RANGE, $sformatf("mrt %h", mrt_values[i]));
    expect_read(REG_GROUP_MRT_BASE + 12'(4 * 5), 1234, "group 5 after a refused write");
  end
  group_set(5, 268435455);
  expect_read(REG_GROUP_MRT_BASE + 12'(4 * 5), 32'h0FFF_FFFF, "largest mrt");

  // Stream WRITE refusals on a configured row
  sched_set(6, 2.0, 12000, 3);
  stream_write_refused(6, 0, 12000, 3, ERROR_RATE_ZERO, "zero rate");
  stream_write_refused(6, (64'd1 << 30) + 1, 32'd1 << 23, 3, ERROR_E2F_RANGE,
                       "e2f one step above 2^45");
  stream_write_refused(6, 64'h3F_FFFF_FFFF, 32'hFF_FFFF, 3, ERROR_E2F_RANGE, "largest e2f");

  // Reserved bits of RATE_HI do not make a rate
  apb_write(REG_STREAM_RATE_LO, 0, error);
  apb_write(REG_STREAM_RATE_HI, 32'hFFFF_FFC0, error);
  apb_write(REG_STREAM_COMMAND, (32'(STREAM_OP_WRITE) << COMMAND_OP_LSB) | 6, error);
  if (!error) tb_error("rate from reserved bits accepted");
  expect_status(ERROR_RATE_ZERO, "rate from reserved bits only");

  // e2f exactly 2^45 is accepted
  apb_write(REG_STREAM_RATE_LO, 32'h4000_0000, error);
  apb_write(REG_STREAM_RATE_HI, 0, error);
  apb_write(REG_STREAM_BURST, 32'h0080_0000, error);
  apb_write(REG_STREAM_CONFIG, 32'h0001_0004, error);
  apb_write(REG_STREAM_COMMAND, (32'(STREAM_OP_WRITE) << COMMAND_OP_LSB) | 7, error);
  if (error) tb_error("e2f of exactly 2^45 refused");
  expect_read(REG_STREAM_E2F_HI, 32'h0000_2000, "e2f 2^45, high word");
  expect_read(REG_STREAM_E2F_LO, 32'h0, "e2f 2^45, low word");
  expect_read(REG_STREAM_CONFIG, 32'h8001_0004, "configured bit after a WRITE");

  // ENABLE and DISABLE of a stream never written
  for (int i = 0; i < 2; i++) begin
    stream_op_e op;
    op = (i == 0) ? STREAM_OP_ENABLE : STREAM_OP_DISABLE;
    sched_set(9, 1.0, 8000, 4);
    apb_read(REG_STREAM_CONFIG, data, error);
    if (!data[CONFIG_CONFIGURED_BIT]) tb_error("configured bit clear after a WRITE");
    stream_snapshot(old_values);
    stream_op(8, op, 1'b0);
    expect_status(ERROR_NOT_CONFIGURED, $sformatf("%s of an unconfigured stream", op.name()));
    stream_snapshot(new_values);
    if (new_values[4][CONFIG_CONFIGURED_BIT])
      tb_error($sformatf("configured bit set after a refused %s", op.name()));
    old_values[4][CONFIG_CONFIGURED_BIT] = 1'b0;
    compare_snapshots(old_values, new_values, $sformatf("refused %s", op.name()));
    stream_op(8, STREAM_OP_READ);
    expect_read(REG_STREAM_CONFIG, 0, "stream 8 after a refused command");
    expect_read(REG_STREAM_RATE_LO, 0, "stream 8 after a refused command");
  end
  stream_op(9, STREAM_OP_DISABLE);
  // The READ of stream 8 cleared the staging fields, so only the configured bit is set
  expect_read(REG_STREAM_CONFIG, 32'h8000_0000, "configured bit after DISABLE");
  stream_op(9, STREAM_OP_READ);
  expect_read(REG_STREAM_CONFIG, 32'h8000_0004, "stream 9 after DISABLE");
  stream_op(9, STREAM_OP_ENABLE);
  stream_op(9, STREAM_OP_READ);
  expect_read(REG_STREAM_CONFIG, 32'h8001_0004, "stream 9 after ENABLE");

  // STATUS keeps the last code through successful accesses and takes the newest refusal
  apb_write(REG_GROUP_MRT_BASE + 12'(4 * 5), 32'hF000_0000, error);
  expect_read(REG_ID, ID_VALUE, "ID between refusals");
  sched_set(9, 1.0, 8000, 4);
  apb_read(REG_STATUS, data, error);
  if (data != 32'(ERROR_MRT_RANGE)) tb_error($sformatf("status %0d after later accesses", data));
  qmap(4, 5, 1, 57, 1'b0);
  expect_status(ERROR_QMAP_PORT, "newest refusal");
  expect_status(ERROR_NONE, "status after the clear");

  // Sweep interval below the minimum, after the address and strobe rules. Bits 19:0 decide,
  // so reserved bits neither cause nor hide a refusal.
  set_sweep_interval(100);
  foreach (sweep_values[i]) begin
    expect_sweep_refused(sweep_values[i], $sformatf("sweep interval %h", sweep_values[i]));
    expect_read(REG_SWEEP_INTERVAL, 100, $sformatf("interval after %h was refused",
                                                   sweep_values[i]));
  end
  expect_refused_write(REG_SWEEP_INTERVAL, 32'd5, 4'b0111, ERROR_STROBE,
                       "short interval with a partial strobe");
  expect_refused_write(REG_SWEEP_INTERVAL + 12'd1, 32'd5, 4'b1111, ERROR_ADDRESS,
                       "short interval at an unaligned address");
  expect_read(REG_SWEEP_INTERVAL, 100, "interval after the address and strobe refusals");
  apb_write(REG_SWEEP_INTERVAL, 32'd15, error);
  apb_write(REG_SWEEP_INTERVAL, SWEEP_INTERVAL_MIN, error);
  if (error) tb_error("sweep interval at the minimum refused");
  expect_read(REG_SWEEP_INTERVAL, SWEEP_INTERVAL_MIN, "interval at the minimum");
  expect_read(REG_STATUS, 32'(ERROR_SWEEP_RANGE), "status kept through an accepted interval");
  expect_status(ERROR_SWEEP_RANGE, "short interval before an accepted one");
  foreach (sweep_accepted[i]) begin
    apb_write(REG_SWEEP_INTERVAL, sweep_accepted[i], error);
    if (error) tb_error($sformatf("sweep interval %h refused", sweep_accepted[i]));
    expect_read(REG_SWEEP_INTERVAL, sweep_accepted[i] & 32'h000F_FFFF,
                $sformatf("interval after %h", sweep_accepted[i]));
  end
  expect_status(ERROR_NONE, "accepted sweep intervals");
  set_sweep_interval(64);

  // Range refusals, reachable only below the release size
  small_model = new(SMALL_PORTS, SMALL_QUEUES_PER_PORT, SMALL_STREAMS, SMALL_GROUPS,
                    SMALL_DESCRIPTORS);
  repeat (4) @(posedge clk);
  small_rst_n <= 1'b1;
  @(posedge clk);
  small_transfer(1'b0, REG_POOL_FREE, 0, data, error);
  if (data != SMALL_DESCRIPTORS) tb_error($sformatf("small instance POOL_FREE %0d", data));
  small_stream_write(1, 64'd1 << 24, 8000, 1, ERROR_NONE, "small WRITE in range");
  small_stream_write(4, 64'd1 << 24, 8000, 1, ERROR_STREAM_RANGE, "stream 4 of 4");
  small_stream_write(1023, 0, 8000, 1, ERROR_STREAM_RANGE, "stream range ahead of zero rate");
  small_stream_write(2, 0, 8000, 5, ERROR_RATE_ZERO, "zero rate ahead of group range");
  small_stream_write(2, 64'd1 << 24, 8000, 2, ERROR_GROUP_RANGE, "group 2 of 2");
  small_stream_write(2, 64'h3F_FFFF_FFFF, 32'hFF_FFFF, 127, ERROR_GROUP_RANGE,
                     "group range ahead of e2f range");
  small_refused(1'b1, REG_STREAM_COMMAND, (32'(STREAM_OP_READ) << COMMAND_OP_LSB) | 4,
                ERROR_STREAM_RANGE, "READ of stream 4");
  small_refused(1'b1, REG_STREAM_COMMAND, (32'(STREAM_OP_ENABLE) << COMMAND_OP_LSB) | 9,
                ERROR_STREAM_RANGE, "ENABLE of stream 9");
  small_refused(1'b1, REG_STREAM_COMMAND, (32'(STREAM_OP_DISABLE) << COMMAND_OP_LSB) | 3,
                ERROR_NOT_CONFIGURED, "DISABLE of stream 3");
  small_transfer(1'b1, REG_STREAM_COMMAND, (32'(STREAM_OP_READ) << COMMAND_OP_LSB) | 1, data,
                 error);
  small_transfer(1'b0, REG_STREAM_CONFIG, 0, data, error);
  if (data != 32'h8001_0001) tb_error($sformatf("small instance stream 1 config %h", data));
  small_refused(1'b1, REG_QMAP_BASE + 12'(4 * 0), 32'h8000_0004, ERROR_QUEUE_RANGE, "queue 4 of 4");
  small_refused(1'b1, REG_QMAP_BASE + 12'(4 * 0), 32'h8000_007F, ERROR_QUEUE_RANGE,
                "queue 127 of 4");
  small_refused(1'b1, REG_QMAP_BASE + 12'(4 * 0), 32'h8000_0002, ERROR_QMAP_PORT,
                "queue 2 for egress port 0");
  small_transfer(1'b1, REG_QMAP_BASE + 12'(4 * 0), 32'h8000_0001, data, error);
  small_refused(1'b1, REG_QMAP_BASE + 12'(4 * 2), 32'h8000_0001, ERROR_QMAP_OWNED,
                "queue 1 for a second ingress port");
  small_refused(1'b1, REG_QMAP_BASE + 12'(4 * 1), 32'h8000_0001, ERROR_QMAP_OWNED,
                "queue 1 for a second class");
  small_transfer(1'b0, REG_QUEUE_OWNER_BASE + 12'(4 * 1), 0, data, error);
  if (data != 32'h8000_0000) tb_error($sformatf("small instance owner of queue 1 %h", data));
  small_refused(1'b0, REG_GROUP_MRT_BASE + 12'(4 * 2), 0, ERROR_ADDRESS, "group 2 read");
  small_refused(1'b1, REG_GROUP_MRT_BASE + 12'(4 * 2), 5, ERROR_ADDRESS, "group 2 write");
  small_refused(1'b0, REG_QMAP_BASE + 12'(4 * 8), 0, ERROR_ADDRESS, "qmap key 8 read");
  small_refused(1'b1, REG_QMAP_BASE + 12'(4 * 8), 32'h8000_0000, ERROR_ADDRESS,
                "qmap key 8 write");
  small_refused(1'b0, REG_QUEUE_OCCUPANCY_BASE + 12'(4 * 4), 0, ERROR_ADDRESS, "occupancy 4");
  small_refused(1'b0, REG_QUEUE_OWNER_BASE + 12'(4 * 4), 0, ERROR_ADDRESS, "owner 4");
  small_transfer(1'b0, REG_GROUP_MRT_BASE + 12'(4 * 1), 0, data, error);
  if (error) tb_error("small instance group 1 refused");
  small_rst_n <= 1'b0;
endtask

// Reset with the APB master and the relay cut, as the frame buffer and the firmware would be
process apb_process;
longint unsigned apb_done_cycle;
bit [31:0] apb_background_data;
bit apb_background_error;
bit apb_background_done;

task automatic apb_background(bit write, bit [APB_ADDR_W-1:0] address, bit [31:0] data);
  apb_background_done = 1'b0;
  fork
    begin
      apb_process = process::self();
      if (write) apb.write(address, data, apb_background_error);
      else apb.read(address, apb_background_data, apb_background_error);
      apb_done_cycle = cycle - 1;
      apb_background_done = 1'b1;
      apb_process = null;
    end
  join_none
  #0;
endtask

// Ports silent in every reset cycle
int unsigned reset_cycles_checked = 0;
bit reset_check_enable = 1'b0;
always @(posedge clk) begin
  if (!rst_n && reset_check_enable) begin
    reset_cycles_checked++;
    if (in_ready !== 1'b0 || offer_valid !== '0 || release_valid !== 1'b0 || pready !== 1'b0 ||
        pslverr !== 1'b0)
      tb_error($sformatf(
               "port active in reset: in_ready %b offer_valid %h release_valid %b pready %b",
               in_ready,
               offer_valid,
               release_valid,
               pready
               ));
  end
end

// First cycle in which each port shows something after the last reset
longint unsigned first_offer_valid_cycle = 0;
longint unsigned first_release_valid_cycle = 0;
longint unsigned first_release_cycle = 0;
bit [NUM_OFFERS-1:0] ready_at_reset_end;
bit release_ready_at_reset_end;
logic rst_n_seen = 1'b0;
always @(posedge clk) begin
  if (rst_n && !rst_n_seen) begin
    first_offer_valid_cycle = 0;
    first_release_valid_cycle = 0;
    first_release_cycle = 0;
    ready_at_reset_end = offer_ready;
    release_ready_at_reset_end = release_ready;
  end
  rst_n_seen <= rst_n;
  if (rst_n) begin
    if (offer_valid != 0 && first_offer_valid_cycle == 0) first_offer_valid_cycle = cycle;
    if (release_valid && first_release_valid_cycle == 0) first_release_valid_cycle = cycle;
    if (release_valid && release_ready && first_release_cycle == 0) first_release_cycle = cycle;
  end
end

// Assert rst_n now, cut the APB master and the relay, and hold reset for the given cycles. With
// start_read set, a read of REG_ID has its setup phase in the first cycle after reset; with a
// descriptor given, the relay presents it from the last reset cycle on.
task automatic reset_cut(int unsigned cycles, bit start_read, bit give_descriptor,
                         descriptor_t descriptor);
  rst_n <= 1'b0;
  reset_check_enable = 1'b1;
  traffic = TRAFFIC_OFF;
  relay.pending.delete();
  if (apb_process != null) begin
    apb_process.kill();
    apb_process = null;
  end
  #1;
  apb.psel = 1'b0;
  apb.penable = 1'b0;
  @(posedge clk);
  model = new(NUM_PORTS, QUEUES_PER_PORT, NUM_STREAMS, NUM_GROUPS, NUM_DESCRIPTORS);
  if (rate_log != "") model.open_log($sformatf("%s.%0d", rate_log, resets));
  resets++;
  sweep_interval = SWEEP_INTERVAL_RESET;
  apb_wait_cycles = 0;
  apb_release_blocked = 1'b0;
  repeat (cycles - 2) @(posedge clk);
  if (give_descriptor) relay.push(descriptor);
  @(posedge clk);
  rst_n <= 1'b1;
  if (start_read) apb_background(1'b0, REG_ID, 0);

  // Return in the second cycle after reset, once the monitors have seen the first
  repeat (2) @(posedge clk);
  #1;
endtask

// Queued heads, pending releases and a stored error code, so a reset has something to clear
task automatic fill_before_reset();
  bit error;
  configure_all_keys(0.05, 100000, 1000000);
  set_sweep_interval(64);
  apb_write(REG_CONTROL, 32'h2, error);
  apb_write(12'hF00, 0, error);
  to_negedge();
  set_ports(1'b0);
  release_sink.enable = 1'b0;
  for (int k = 0; k < 200; k++) begin
    int unsigned egress;
    int unsigned ingress;
    bit cls;
    egress = rng.below(NUM_PORTS);
    ingress = rng.below(NUM_PORTS);
    cls = rng.below(2);
    send(new_buffer(), 64, stream_of_queue(queue_of(egress, ingress, cls)), ingress, egress, cls,
         now_ext);
  end
  for (int k = 0; k < 8; k++) send(new_buffer(), 64, 1000, 0, 0, 1'b0, now_ext);
  relay.wait_idle();
  wait_cycles(100);
  if (offer_valid == 0) tb_error("no offer waiting before the reset");
  if (!release_valid) tb_error("no release waiting before the reset");
  model.expect_drained = 1'b0;
endtask

// Every stream unconfigured and every table empty, apart from what the test wrote since
task automatic check_reset_state(int unsigned configured_stream, int unsigned mapped_key,
                                 int unsigned owned_queue, int unsigned written_group);
  bit [31:0] data;
  bit error;
  bit [31:0] pass;
  bit [31:0] discard;
  bit [31:0] config_value;
  bit [47:0] bucket;
  for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
    if (s == configured_stream) continue;
    stream_read(s, pass, discard, config_value, bucket);
    if (pass != 0 || discard != 0 || config_value != 0 || bucket != 0)
      tb_error($sformatf("stream %0d after reset: pass %0d discard %0d config %h bucket %h", s,
                         pass, discard, config_value, bucket));
  end
  for (int unsigned k = 0; k < NUM_QUEUES; k++) begin
    if (k != written_group)
      expect_read(REG_GROUP_MRT_BASE + 12'(4 * k), 0, $sformatf("group %0d after reset", k));
    if (k != mapped_key) begin
      apb_read(REG_QMAP_BASE + 12'(4 * k), data, error);
      if (data[QMAP_VALID_BIT]) tb_error($sformatf("qmap key %0d valid after reset", k));
    end
    if (k != owned_queue)
      expect_read(REG_QUEUE_OWNER_BASE + 12'(4 * k), 0, $sformatf("owner %0d after reset", k));
    expect_read(REG_QUEUE_OCCUPANCY_BASE + 12'(4 * k), 0, $sformatf("occupancy %0d after reset",
                                                                   k));
  end
  expect_read(REG_COUNT_UNMAPPED, 0, "unmapped count after reset");
  expect_read(REG_COUNT_ARRIVAL, 0, "arrival count after reset");
  expect_read(REG_COUNT_POOL, 0, "pool count after reset");
  expect_read(REG_POOL_FREE, NUM_DESCRIPTORS, "POOL_FREE after reset");
  expect_read(REG_SWEEP_INTERVAL, 32'h400, "SWEEP_INTERVAL after reset");
  expect_read(REG_CONTROL, 32'h1, "CONTROL after reset");
endtask

// Minimal configuration and one frame, for the first offer possible after reset
task automatic first_frame_after_reset(output longint unsigned accept_cycle);
  int index;
  bit [BUFFER_W-1:0] buffer;
  sched_set(20, 0.05, 100000, 20);
  qmap(0, 0, 1, queue_of(0, 0, 1));
  buffer = new_buffer();
  send(buffer, 64, 20, 0, 0, 1'b1, now_ext);
  wait_offer(buffer, 0, 2000, index);
  if (index < 0) begin
    tb_error("first frame after reset not offered");
    accept_cycle = 0;
    return;
  end
  accept_cycle = offers[index].cycle;
  if (first_offer_valid_cycle != accept_cycle)
    tb_error($sformatf("first offer after reset valid in cycle %0d, taken in cycle %0d",
                       first_offer_valid_cycle, accept_cycle));
endtask

task automatic test_reset_mid_traffic();
  descriptor_t spare;
  longint unsigned accept_cycle;
  bit [31:0] data;
  bit error;
  bit cut = 1'b0;
  int unsigned reset_length;

  configure_all_keys(0.05, 100000, 1000000);
  set_sweep_interval(64);
  apb_write(REG_CONTROL, 32'h2, error);
  apb_write(12'hF00, 0, error);
  set_ports(1'b1, 30);
  release_sink.backpressure_percent = 50;
  traffic_length = 64;
  start_traffic(TRAFFIC_SATURATE);

  // Discards keep the release port busy too
  fork
    begin
      while (traffic != TRAFFIC_OFF) begin
        if (relay.pending.size() < 8) send(new_buffer(), 64, 1000, 1, 2, 1'b0, now_ext);
        wait_cycles(7);
      end
    end
  join_none
  wait_cycles(2000 + rng.below(1000));
  apb_read(REG_POOL_FREE, data, error);
  $display("INFO before the reset: POOL_FREE %0d, %0d frames taken, %0d offers", data,
           ingress_count, offer_count);

  // A stream command in its wait states when reset comes
  apb_write(REG_STREAM_RATE_LO, 32'h1000_0000, error);
  apb_write(REG_STREAM_BURST, 32'h1000, error);
  apb_write(REG_STREAM_CONFIG, 32'h0001_0011, error);
  for (int attempt = 0; attempt < 20 && !cut; attempt++) begin
    apb_background(1'b1, REG_STREAM_COMMAND, (32'(STREAM_OP_WRITE) << COMMAND_OP_LSB) |
                   (1001 + attempt));
    for (int k = 0; k < 40 && !apb_background_done; k++) begin
      @(posedge clk);
      if (psel && penable && !pready && in_valid && release_valid && offer_valid != 0) begin
        cut = 1'b1;
        break;
      end
    end
    while (!cut && !apb_background_done) @(posedge clk);
  end
  if (!cut) tb_error("no cycle with the APB command waiting and every port busy");
  if (!relay.busy) tb_error("relay idle when reset is asserted");

  // Reset, then the three accesses in the first cycle after it
  spare.buffer = new_buffer();
  spare.length = 64;
  spare.stream = 1002;
  spare.ingress = 0;
  spare.egress = 0;
  spare.cls = 1'b0;
  spare.arrival = now_ext;
  reset_length = 2 + rng.below(10);
  to_negedge();
  set_ports(1'b1, 0);
  set_ports_unlimited(1'b1);
  release_sink.backpressure_percent = 0;
  reset_cut(reset_length, 1'b1, !relay.busy, spare);
  if (ready_at_reset_end != '1)
    tb_error($sformatf("offer_ready %h at reset end", ready_at_reset_end));
  if (!release_ready_at_reset_end) tb_error("release_ready low at reset end");
  while (!apb_background_done) @(posedge clk);
  if (apb_background_error || apb_background_data != ID_VALUE)
    tb_error("ID read with its setup phase in the first cycle after reset");
  if (apb_done_cycle != reset_end_cycle + 1)
    tb_error($sformatf("ID read completed in cycle %0d, reset ended in cycle %0d", apb_done_cycle,
                       reset_end_cycle));
  if (last_ingress_cycle != reset_end_cycle)
    tb_error($sformatf("descriptor taken in cycle %0d, first cycle after reset %0d",
                       last_ingress_cycle, reset_end_cycle));
  wait_cycles(40);
  if (first_release_cycle == 0 || first_release_cycle != first_release_valid_cycle)
    tb_error("release of the first descriptor not taken in its first valid cycle");
  first_frame_after_reset(accept_cycle);
  $display("INFO reset held %0d cycles, first cycle after it %0d, APB read done in %0d",
           reset_length, reset_end_cycle, apb_done_cycle);
  $display("INFO first release %0d, frame after configuration taken %0d, offer accepted %0d",
           first_release_cycle, last_ingress_cycle, accept_cycle);
  $display("INFO first offer accept %0d cycles after reset, %0d after its frame",
           accept_cycle - reset_end_cycle, accept_cycle - last_ingress_cycle);
  expect_read(REG_COUNT_UNCONFIGURED, 1, "unconfigured count after reset");
  expect_status(ERROR_NONE, "status after reset");
  check_reset_state(20, key_of(0, 0, 1), queue_of(0, 0, 1), 1000);
  set_ports_unlimited(1'b0);
  drain(0);
  check_global_counters();
  if (reset_cycles_checked < reset_length) tb_error("reset cycles not checked");
endtask

// Each access alone in the first cycle after reset, then all three together
task automatic test_first_cycle_after_reset();
  descriptor_t spare;
  longint unsigned accept_cycle;
  longint unsigned ingress_before;
  bit [31:0] data;
  bit error;

  for (int variant = 0; variant < 4; variant++) begin
    bit with_apb;
    bit with_ingress;
    bit with_ready;
    with_apb = variant == 0 || variant == 3;
    with_ingress = variant == 1 || variant == 3;
    with_ready = variant == 2 || variant == 3;
    fill_before_reset();
    ingress_before = ingress_count;
    spare.buffer = new_buffer();
    spare.length = 64;
    spare.stream = 5;
    spare.ingress = 1;
    spare.egress = 1;
    spare.cls = 1'b1;
    spare.arrival = now_ext;
    to_negedge();
    set_ports(with_ready, 0);
    set_ports_unlimited(1'b1);
    release_sink.enable = with_ready;
    reset_cut(3 + variant, with_apb, with_ingress, spare);
    if (with_ready && (ready_at_reset_end != '1 || !release_ready_at_reset_end))
      tb_error("readies low at reset end");
    if (with_apb) begin
      while (!apb_background_done) @(posedge clk);
      if (apb_background_error || apb_background_data != ID_VALUE || apb_done_cycle !=
          reset_end_cycle + 1)
        tb_error($sformatf("variant %0d: ID read after reset gives %h in cycle %0d", variant,
                           apb_background_data, apb_done_cycle));
    end
    if (with_ingress && (last_ingress_cycle != reset_end_cycle ||
                         ingress_count != ingress_before + 1))
      tb_error($sformatf("variant %0d: descriptor taken in cycle %0d, first cycle after reset %0d",
                         variant, last_ingress_cycle, reset_end_cycle));
    if (!with_ingress && ingress_count != ingress_before)
      tb_error($sformatf("variant %0d: a descriptor was taken", variant));
    wait_cycles(60);

    // Nothing queued or discarded before the reset comes out after it
    if (first_offer_valid_cycle != 0)
      tb_error($sformatf("variant %0d: offer after reset", variant));
    if (with_ingress != (first_release_valid_cycle != 0))
      tb_error($sformatf("variant %0d: release after reset in cycle %0d", variant,
                         first_release_valid_cycle));
    to_negedge();
    set_ports(1'b1, 0);
    release_sink.enable = 1'b1;
    wait_cycles(40);
    expect_read(REG_COUNT_UNCONFIGURED, 32'(with_ingress), "unconfigured count after reset");
    expect_status(ERROR_NONE, "status after reset");
    if (variant == 3) begin
      first_frame_after_reset(accept_cycle);
      $display("INFO all together: first offer accept %0d cycles after reset",
               accept_cycle - reset_end_cycle);
      check_reset_state(20, key_of(0, 0, 1), queue_of(0, 0, 1), 1000);
    end else begin
      expect_read(REG_POOL_FREE, NUM_DESCRIPTORS, "POOL_FREE after reset");
      expect_read(REG_QMAP_BASE + 12'(4 * key_of(2, 3, 1)), 0, "qmap after reset");
      expect_read(REG_SWEEP_INTERVAL, 32'h400, "SWEEP_INTERVAL after reset");
      expect_read(REG_CONTROL, 32'h1, "CONTROL after reset");
    end
    set_ports_unlimited(1'b0);
    drain(0);
    check_global_counters();
  end
endtask

// Stream and global counters under random traffic with every kind of discard
typedef enum int {
  KIND_FAST,
  KIND_SMALL_BURST,
  KIND_RESIDENCE,
  KIND_DISABLED,
  KIND_UNCONFIGURED
} stream_kind_e;

task automatic test_counters_random();
  stream_kind_e kinds[NUM_QUEUES];
  bit mapped[NUM_QUEUES];
  int unsigned frames;
  int unsigned pool_frames;
  int unsigned fast_keys[$];
  int unsigned burst_streams;
  int unsigned residence_streams;
  longint unsigned stream_discards;
  bit [31:0] data;
  bit error;

  frames = 4000;
  void'($value$plusargs("FRAMES=%d", frames));
  set_ports(1'b1, 20);
  release_sink.backpressure_percent = 20;
  relay.idle_percent = 10;
  set_sweep_interval(256);

  // One stream and one group per queue, each of one kind
  for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
    int unsigned stream;
    int unsigned roll;
    stream = stream_of_queue(queue);
    roll = rng.below(100);
    kinds[queue] = (roll < 8) ? KIND_UNCONFIGURED : (roll < 14) ? KIND_DISABLED :
        (roll < 30) ? KIND_SMALL_BURST : (roll < 45) ? KIND_RESIDENCE : KIND_FAST;
    case (kinds[queue])
      KIND_DISABLED: sched_set(stream, 0.05, 200000, queue, 1'b0);
      KIND_SMALL_BURST: begin
        sched_set(stream, 0.1, 8 * rng.range(64, 400), queue);
        group_set(queue, 1000000);
      end
      KIND_RESIDENCE: begin
        sched_set(stream, 8.0, 8 * 1522 * 2, queue);
        group_set(queue, rng.range(5000, 30000));
      end
      KIND_FAST: begin
        sched_set(stream, 0.05, 200000, queue);
        group_set(queue, 2000000);
      end
      default: ;
    endcase
  end
  for (int e = 0; e < NUM_PORTS; e++) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        int unsigned queue;
        queue = queue_of(e, i, c);
        mapped[queue] = !rng.percent(8);
        if (mapped[queue]) qmap(e, i, c, queue);
        if (mapped[queue] && kinds[queue] == KIND_FAST) fast_keys.push_back(key_of(e, i, c));
      end
    end
  end

  // Random traffic: wrong handles, bad arrivals, long frames and copies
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
    stream = rng.percent(4) ? rng.below(NUM_STREAMS) : stream_of_queue(queue_of(egress, ingress,
                                                                                  cls));
    length = rng.percent(10) ? rng.range(1523, 3000) : rng.range(64, 1522);
    arrival = now_ext - rng.below(2000) * NS;
    if (rng.percent(2)) arrival = now_ext + MS;
    if (rng.percent(2)) arrival = now_ext - (64'd1 << 40) - MS;
    buffer = new_buffer();
    send(buffer, length, stream, ingress, egress, cls, arrival,
         rng.percent(30) ? rng.below(20) : 0);
    if (rng.percent(5))
      send(buffer, length, stream, ingress, (egress + 1) % NUM_PORTS, cls, arrival);
    if (f % 500 == 499) begin
      apb_read(REG_COUNT_UNCONFIGURED + 12'(4 * rng.below(4)), data, error);
      apb_read(REG_POOL_FREE, data, error);
    end
  end
  drain(20 * US);

  // Pool exhaustion: no port takes a frame from empty queues until every credit is gone
  wait_cycles(300);
  to_negedge();
  set_ports(1'b0);
  release_sink.backpressure_percent = 0;
  relay.idle_percent = 0;
  pool_frames = 0;
  while (pool_frames < NUM_DESCRIPTORS + 300) begin
    int unsigned key;
    int unsigned egress;
    int unsigned ingress;
    bit cls;
    key = fast_keys[rng.below(fast_keys.size())];
    egress = key >> (PORT_W + 1);
    ingress = (key >> 1) & ((1 << PORT_W) - 1);
    cls = key[0];
    send(new_buffer(), 64, stream_of_queue(queue_of(egress, ingress, cls)), ingress, egress, cls,
         now_ext - rng.below(500) * NS);
    pool_frames++;
    if (relay.pending.size() > 64) relay.wait_idle();
  end
  relay.wait_idle();
  wait_cycles(200);
  apb_read(REG_POOL_FREE, data, error);
  if (data != 0) tb_error($sformatf("POOL_FREE %0d after %0d frames on held ports", data,
                                    pool_frames));
  to_negedge();
  set_ports_unlimited(1'b1);
  set_ports(1'b1);
  drain(0);
  set_ports_unlimited(1'b0);

  // Read back every stream and the global counters
  for (int unsigned s = 0; s < NUM_STREAMS; s++) check_stream_counters(s);
  check_global_counters();

  // Every kind of discard took place
  burst_streams = 0;
  residence_streams = 0;
  stream_discards = 0;
  for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
    int unsigned discards;
    discards = model.expected_discard(stream_of_queue(queue));
    stream_discards += discards;
    if (kinds[queue] == KIND_SMALL_BURST && discards != 0) burst_streams++;
    if (kinds[queue] == KIND_RESIDENCE && discards != 0) residence_streams++;
  end
  $display("INFO counters: unconfigured %0d unmapped %0d arrival %0d pool %0d, stream discards %0d",
           model.expected_unconfigured(), model.expected_unmapped(), model.expected_arrival(),
           model.expected_pool(), stream_discards);
  if (model.expected_unconfigured() == 0 || model.expected_unmapped() == 0 ||
      model.expected_arrival() == 0 || model.expected_pool() == 0 || burst_streams == 0 ||
      residence_streams == 0)
    tb_error("a kind of discard never happened");
endtask

// A key remapped while its frames are still in the pipeline. With a class 1 key the old queue
// loses its owner and so falls to class 0 with frames still in it.
task automatic test_remap_under_traffic(bit cls);
  int unsigned rounds;
  rounds = 8;
  set_sweep_interval(64);
  for (int unsigned round = 0; round < rounds; round++) begin
    int unsigned ingress;
    int unsigned old_queue;
    int unsigned new_queue;
    int unsigned stream;
    int unsigned count;
    bit block_release;
    bit [31:0] occupancy_now;
    bit [31:0] occupancy_old;
    bit [31:0] occupancy_new;
    bit error;

    ingress = round;
    old_queue = 4 * QUEUES_PER_PORT + 2 * ingress + cls;
    new_queue = 4 * QUEUES_PER_PORT + 2 * ingress + !cls;
    stream = 400 + round;
    block_release = round % 2 == 1;
    sched_set(stream, 0.05, 400000, 40 + round);
    group_set(40 + round, 1000000);
    qmap(4, ingress, cls, old_queue);
    to_negedge();
    set_port_enable(4, 1'b0);

    // Traffic on the key, with the pipeline entry held back by the release path in odd rounds
    count = 20 + rng.below(30);
    if (block_release) begin
      release_sink.enable = 1'b0;
      for (int k = 0; k < 17; k++) send(new_buffer(), 64, 1000, ingress, 4, cls, now_ext);
    end
    for (int k = 0; k < count; k++)
      send(new_buffer(), 64 + rng.below(200), stream, ingress, 4, cls, now_ext - rng.below(100) *
           NS, rng.percent(20) ? 1 : 0);
    if (block_release) wait_cycles(10 + rng.below(20));
    else begin
      relay.wait_idle();
      wait_cycles(rng.below(6));
    end

    // Firmware stops the key, remaps it and reads the old queue at once
    model.open_remap = 1'b1;
    qmap(4, ingress, cls, new_queue);
    apb_read(REG_QUEUE_OCCUPANCY_BASE + 12'(4 * old_queue), occupancy_now, error);
    model.open_remap = 1'b0;
    release_sink.enable = 1'b1;
    relay.wait_idle();
    wait_cycles(300);
    apb_read(REG_QUEUE_OCCUPANCY_BASE + 12'(4 * old_queue), occupancy_old, error);
    apb_read(REG_QUEUE_OCCUPANCY_BASE + 12'(4 * new_queue), occupancy_new, error);
    if (model.remap_pending) void'(model.resolve_remap(occupancy_new));
    $display("INFO round %0d: %0d frames, old queue %0d at once and %0d later, new queue %0d",
             round, count, occupancy_now, occupancy_old, occupancy_new);
    if (occupancy_now != occupancy_old)
      tb_error($sformatf(
               "round %0d: old queue read %0d right after the qmap write, %0d once quiet",
               round,
               occupancy_now,
               occupancy_old
               ));
    if (occupancy_old + occupancy_new != count)
      tb_error($sformatf("round %0d: %0d + %0d frames queued of %0d sent", round, occupancy_old,
                         occupancy_new, count));
    to_negedge();
    set_port_enable(4, 1'b1);
    drain(0);
    check_stream_counters(stream);
  end
  check_global_counters();
endtask

// APB operations on a stream while its frames are in the pipeline. The stream's frames are
// checked here rather than by the model: the operation takes effect at one point of the
// ingress order, and every point the specification allows is tried.
typedef struct {
  bit full;
  longint bucket;
  bit group_valid;
  longint group_time;
  longint unsigned pass;
  longint unsigned discard;
  longint unsigned unconfigured;
  longint unsigned ns_per_bit;
  longint unsigned burst;
  longint e2f;
  bit enable;
  longint mrt;
} external_state_t;

typedef struct {
  bit [BUFFER_W-1:0] buffer;
  int unsigned length;
  longint arrival;
  longint unsigned accept_cycle;
} external_frame_t;

localparam int unsigned EXTERNAL_STREAM = 300;
localparam int unsigned EXTERNAL_GROUP = 100;
localparam int unsigned EXTERNAL_EGRESS = 5;
localparam int unsigned EXTERNAL_INGRESS = 2;

external_frame_t external_frames[$];
bit external_capture = 1'b0;
longint unsigned external_release_cycle[bit [BUFFER_W-1:0]];
bit [APB_ADDR_W-1:0] watched_address;
longint unsigned watched_setup_cycle;
longint unsigned watched_done_cycle;

always @(posedge clk) begin
  if (rst_n && external_capture) begin
    if (in_valid && in_ready && in_stream == STREAM_W'(EXTERNAL_STREAM))
      external_frames.push_back('{in_buffer, in_length, longint'(in_arrival_unwrapped), cycle});
    if (release_valid && release_ready) external_release_cycle[release_buffer] = cycle;
    if (psel && !penable && pwrite && paddr == watched_address) watched_setup_cycle = cycle;
    if (psel && penable && pready && pwrite && paddr == watched_address) watched_done_cycle = cycle;
  end
end

function automatic longint external_max(longint x, longint y);
  return (x > y) ? x : y;
endfunction

// One frame through the exact update, in unbounded integer time
function automatic void external_step(ref external_state_t state, input external_frame_t frame,
                                      output bit kept, output longint eligibility);
  longint recovery;
  longint start;
  longint finish;
  kept = 1'b0;
  eligibility = 0;
  if (!state.enable) begin
    state.unconfigured++;
    return;
  end
  if (8 * frame.length > state.burst) begin
    state.discard++;
    return;
  end
  recovery = longint'((64'(8 * frame.length) * state.ns_per_bit + 255) >> 8);
  if (state.full) begin
    // Bucket full since the first WRITE, so S and F are at or before the arrival
    start = frame.arrival;
    finish = frame.arrival;
  end else begin
    start = state.bucket + recovery;
    finish = state.bucket + state.e2f;
  end
  eligibility = external_max(frame.arrival, start);
  if (state.group_valid) eligibility = external_max(eligibility, state.group_time);
  if (eligibility > frame.arrival + (state.mrt << 16)) begin
    state.discard++;
    return;
  end
  state.group_valid = 1'b1;
  state.group_time = eligibility;
  if (!state.full && eligibility < finish) state.bucket = start;
  else if (8 * frame.length == state.burst) state.bucket = eligibility;
  else state.bucket = eligibility - state.e2f + recovery;
  state.full = 1'b0;
  state.pass++;
  kept = 1'b1;
endfunction

typedef enum int {
  EXTERNAL_READ,
  EXTERNAL_RATE,
  EXTERNAL_DISABLE,
  EXTERNAL_ENABLE,
  EXTERNAL_GROUP_WRITE
} external_op_e;

function automatic void external_apply(ref external_state_t state, input external_op_e op,
                                       input longint unsigned ns_per_bit, input longint mrt);
  case (op)
    EXTERNAL_RATE: begin
      state.ns_per_bit = ns_per_bit;
      state.e2f = longint'((state.burst * ns_per_bit) >> 8);
    end
    EXTERNAL_DISABLE: state.enable = 1'b0;
    EXTERNAL_ENABLE: state.enable = 1'b1;
    EXTERNAL_GROUP_WRITE: state.mrt = mrt;
    default: ;
  endcase
endfunction

// Outcome of a frame: 1 kept with its eligibility time, 0 released, -1 none seen, 2 both
function automatic int external_outcome(bit [BUFFER_W-1:0] buffer, output bit [47:0] eligibility,
                                        output longint unsigned seen_cycle);
  int index;
  int released;
  index = find_offer(buffer, EXTERNAL_EGRESS);
  released = count_releases(buffer);
  eligibility = 0;
  seen_cycle = 0;
  if (index >= 0 && released == 0 && offers[index].cls) begin
    eligibility = offers[index].eligibility;
    seen_cycle = offers[index].cycle;
    return 1;
  end
  if (index < 0 && released == 1 && external_release_cycle.exists(buffer)) begin
    seen_cycle = external_release_cycle[buffer];
    return 0;
  end
  return (index < 0 && released == 0) ? -1 : 2;
endfunction

task automatic external_phase(int unsigned phase, external_op_e op, ref external_state_t states[$],
                              input longint unsigned new_rate, input longint new_mrt);
  int unsigned count;
  int unsigned trigger;
  int unsigned low;
  int unsigned high;
  external_state_t survivors[$];
  bit [31:0] read_pass;
  bit [31:0] read_discard;
  bit [31:0] read_bucket_low;
  bit [31:0] read_bucket_high;
  bit [31:0] data;
  bit error;
  int outcomes[$];
  bit [47:0] times[$];
  longint unsigned seen[$];
  bit pending;
  string points = "";

  external_frames.delete();
  count = 8 + rng.below(10);
  trigger = 1 + rng.below(count - 2);

  // Late group writes, where the frames are close to their residence limit
  if (op == EXTERNAL_GROUP_WRITE) trigger = count - 2 - rng.below(3);

  // Staging for a rate WRITE goes in before the frames, the command itself among them
  if (op == EXTERNAL_RATE) begin
    apb_write(REG_STREAM_RATE_LO, new_rate[31:0], error);
    apb_write(REG_STREAM_RATE_HI, 32'(new_rate[37:32]), error);
    apb_write(REG_STREAM_BURST, 32'(states[0].burst), error);
    apb_write(REG_STREAM_CONFIG, (32'(states[0].enable) << CONFIG_ENABLE_BIT) | EXTERNAL_GROUP,
              error);
  end
  watched_address = (op == EXTERNAL_GROUP_WRITE) ? REG_GROUP_MRT_BASE + 12'(4 * EXTERNAL_GROUP) :
      REG_STREAM_COMMAND;
  watched_setup_cycle = 0;
  watched_done_cycle = 0;
  for (int k = 0; k < count; k++)
    send(new_buffer(), rng.range(100, 600), EXTERNAL_STREAM, EXTERNAL_INGRESS, EXTERNAL_EGRESS,
         1'b1, now_ext - rng.below(1000) * NS, rng.percent(30) ? rng.below(4) : 0);
  while (external_frames.size() < trigger) @(posedge clk);
  case (op)
    EXTERNAL_READ: apb_write(REG_STREAM_COMMAND, EXTERNAL_STREAM, error);
    EXTERNAL_RATE:
    apb_write(REG_STREAM_COMMAND, (32'(STREAM_OP_WRITE) << COMMAND_OP_LSB) | EXTERNAL_STREAM,
              error);
    EXTERNAL_DISABLE:
    apb_write(REG_STREAM_COMMAND, (32'(STREAM_OP_DISABLE) << COMMAND_OP_LSB) | EXTERNAL_STREAM,
              error);
    EXTERNAL_ENABLE:
    apb_write(REG_STREAM_COMMAND, (32'(STREAM_OP_ENABLE) << COMMAND_OP_LSB) | EXTERNAL_STREAM,
              error);
    default: apb_write(REG_GROUP_MRT_BASE + 12'(4 * EXTERNAL_GROUP), 32'(new_mrt), error);
  endcase
  if (error) tb_error($sformatf("phase %0d: %s refused", phase, op.name()));
  if (op == EXTERNAL_READ) begin
    apb_read(REG_STREAM_PASS, read_pass, error);
    apb_read(REG_STREAM_DISCARD, read_discard, error);
    apb_read(REG_STREAM_BUCKET_LO, read_bucket_low, error);
    apb_read(REG_STREAM_BUCKET_HI, read_bucket_high, error);
  end
  relay.wait_idle();

  // Every frame offered or released
  for (int round = 0; round < 200; round++) begin
    bit [47:0] eligibility;
    longint unsigned seen_cycle;
    pending = 1'b0;
    foreach (external_frames[k])
      if (external_outcome(external_frames[k].buffer, eligibility, seen_cycle) < 0) pending = 1'b1;
    if (!pending) break;
    advance_time(2 * US);
  end
  foreach (external_frames[k]) begin
    bit [47:0] eligibility;
    longint unsigned seen_cycle;
    outcomes.push_back(external_outcome(external_frames[k].buffer, eligibility, seen_cycle));
    times.push_back(eligibility);
    seen.push_back(seen_cycle);
  end
  if (external_frames.size() != count) tb_error($sformatf("phase %0d: %0d of %0d frames taken",
                                                          phase, external_frames.size(), count));

  // Points of the ingress order the specification allows
  low = 0;
  high = count;
  foreach (external_frames[k]) begin
    if (outcomes[k] >= 0 && seen[k] < watched_setup_cycle) low = k + 1;
    if (external_frames[k].accept_cycle > watched_done_cycle && high == count) high = k;
  end

  foreach (states[c]) begin
    for (int unsigned split = low; split <= high && split <= count; split++) begin
      external_state_t state;
      bit same;
      state = states[c];
      same  = 1'b1;
      for (int unsigned k = 0; k < count; k++) begin
        bit kept;
        longint eligibility;
        if (k == split) begin
          if (op == EXTERNAL_READ && (read_pass != 32'(state.pass) ||
                                      read_discard != 32'(state.discard) ||
                                      (!state.full && {read_bucket_high[15:0], read_bucket_low} !=
                                       state.bucket[47:0])))
            same = 1'b0;
          external_apply(state, op, new_rate, new_mrt);
        end
        external_step(state, external_frames[k], kept, eligibility);
        if (outcomes[k] != int'(kept) || (kept && times[k] != eligibility[47:0])) same = 1'b0;
      end
      if (split == count) begin
        if (op == EXTERNAL_READ && (read_pass != 32'(state.pass) ||
                                    read_discard != 32'(state.discard) ||
                                    (!state.full && {read_bucket_high[15:0], read_bucket_low} !=
                                     state.bucket[47:0])))
          same = 1'b0;
        external_apply(state, op, new_rate, new_mrt);
      end
      if (same) begin
        foreach (survivors[m]) if (survivors[m] == state) same = 1'b0;
        if (same) survivors.push_back(state);
        if (same || survivors.size() == 0) points = {points, $sformatf(" %0d", split)};
        else if (points.len() == 0 || points.substr(points.len() - 1, points.len() - 1) != "+")
          points = {points, "+"};
      end
    end
  end
  $display("INFO phase %0d %s: %0d frames, command after frame %0d, points %0d..%0d allowed",
           phase, op.name(), count, trigger, low, high);
  $display("INFO   %0d histories left, points%s", survivors.size(), points);
  if (survivors.size() == 0) begin
    tb_error($sformatf("phase %0d: %s, no point of the ingress order explains the outcomes",
                       phase, op.name()));
    foreach (external_frames[k])
      $display("INFO   frame %0d buffer %0d length %0d arrival %h taken %0d: %0d %h %0d", k,
               external_frames[k].buffer, external_frames[k].length,
               external_frames[k].arrival[47:0], external_frames[k].accept_cycle, outcomes[k],
               times[k], seen[k]);
    $display("INFO   command setup %0d done %0d", watched_setup_cycle, watched_done_cycle);
    if (op == EXTERNAL_READ)
      $display("INFO   READ pass %0d discard %0d bucket %h%h", read_pass, read_discard,
               read_bucket_high[15:0], read_bucket_low);
    // Carry on from the latest point so later phases still run
    external_apply(states[0], op, new_rate, new_mrt);
    foreach (external_frames[k]) begin
      bit kept;
      longint eligibility;
      external_step(states[0], external_frames[k], kept, eligibility);
    end
    states = '{states[0]};
  end else states = survivors;
endtask

task automatic test_apb_with_traffic();
  external_state_t states[$];
  external_state_t start;
  external_op_e ops[$];
  longint unsigned rates[2];
  longint mrts[3];
  int unsigned rate_index;
  int unsigned mrt_index;
  bit [31:0] pass;
  bit [31:0] discard;
  bit [31:0] config_value;
  bit [47:0] bucket;
  bit [31:0] data;
  bit error;
  bit found;

  rates = '{64'd16_777_259, 64'd25_165_843};
  mrts = '{30000, 8000, 100000};
  set_sweep_interval(64);
  model.external_stream[EXTERNAL_STREAM] = 1'b1;
  model.external_group[EXTERNAL_GROUP] = 1'b1;
  model.external_port[EXTERNAL_EGRESS] = 1'b1;
  external_capture = 1'b1;
  set_ports_unlimited(1'b1);

  // Stream near 1 ns per bit, a burst of 2,000 bytes and 30 us of residence. The rates have low
  // bits set so that both roundings matter.
  start.full = 1'b1;
  start.bucket = 0;
  start.group_valid = 1'b0;
  start.group_time = 0;
  start.pass = 0;
  start.discard = 0;
  start.unconfigured = 0;
  start.ns_per_bit = rates[0];
  start.burst = 8 * 2000;
  start.e2f = longint'((start.burst * start.ns_per_bit) >> 8);
  start.enable = 1'b1;
  start.mrt = mrts[0];
  apb_write(REG_STREAM_RATE_LO, rates[0][31:0], error);
  apb_write(REG_STREAM_RATE_HI, 32'(rates[0][37:32]), error);
  apb_write(REG_STREAM_BURST, 8 * 2000, error);
  apb_write(REG_STREAM_CONFIG, (32'd1 << CONFIG_ENABLE_BIT) | EXTERNAL_GROUP, error);
  apb_write(REG_STREAM_COMMAND, (32'(STREAM_OP_WRITE) << COMMAND_OP_LSB) | EXTERNAL_STREAM, error);
  group_set(EXTERNAL_GROUP, 30000);
  qmap(EXTERNAL_EGRESS, EXTERNAL_INGRESS, 1'b1, queue_of(EXTERNAL_EGRESS, EXTERNAL_INGRESS, 1'b1));
  states.push_back(start);

  ops = '{
      EXTERNAL_READ,
      EXTERNAL_RATE,
      EXTERNAL_READ,
      EXTERNAL_DISABLE,
      EXTERNAL_ENABLE,
      EXTERNAL_GROUP_WRITE,
      EXTERNAL_READ,
      EXTERNAL_RATE,
      EXTERNAL_GROUP_WRITE,
      EXTERNAL_DISABLE,
      EXTERNAL_READ,
      EXTERNAL_ENABLE,
      EXTERNAL_GROUP_WRITE,
      EXTERNAL_READ
  };
  rate_index = 0;
  mrt_index  = 0;
  foreach (ops[p]) begin
    if (ops[p] == EXTERNAL_RATE) rate_index = 1 - rate_index;
    if (ops[p] == EXTERNAL_GROUP_WRITE) mrt_index = (mrt_index + 1) % 3;
    external_phase(p, ops[p], states, rates[rate_index], mrts[mrt_index]);
    advance_time(rng.range(10, 60) * US);
  end

  // Quiet read-back: the row and the unconfigured count of one surviving history
  stream_read(EXTERNAL_STREAM, pass, discard, config_value, bucket);
  apb_read(REG_COUNT_UNCONFIGURED, data, error);
  found = 1'b0;
  foreach (states[c])
    if (pass == 32'(states[c].pass) && discard == 32'(states[c].discard) &&
        data == 32'(states[c].unconfigured) && (states[c].full || bucket == states[c].bucket[47:0]))
      found = 1'b1;
  if (!found)
    tb_error($sformatf("final READ pass %0d discard %0d bucket %h, unconfigured %0d: no history",
                       pass, discard, bucket, data));
  set_ports_unlimited(1'b0);
  drain(0);
endtask

task automatic run_register_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "register_reset_values": fork test_register_reset_values(); join
    "refusals": fork test_refusals(); join
    "counters_random": fork test_counters_random(); join
    "apb_with_traffic": fork test_apb_with_traffic(); join
    "remap_under_traffic": fork test_remap_under_traffic(1'b0); join
    "remap_class_change": fork test_remap_under_traffic(1'b1); join
    "reset_mid_traffic": fork test_reset_mid_traffic(); join
    "first_cycle_after_reset": fork test_first_cycle_after_reset(); join
    default: found = 1'b0;
  endcase
endtask

// Cycle budget of a test in this file, 0 for the default
function automatic longint unsigned register_budget(string name);
  case (name)
    "register_reset_values": return 600_000;
    "counters_random": return 2_000_000;
    "apb_with_traffic": return 2_000_000;
    default: return 0;
  endcase
endfunction
