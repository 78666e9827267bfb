// APB master of the netlist testbenches, included inside the bench module.
// The bench declares the APB signals, DRIVE_DELAY, fail() and
// wait_limit(write, address), the wait states an access may take.

// Completion sampled in mid-cycle, so a netlist's zero-delay outputs settle first
task automatic apb_transfer(input bit write, input logic [APB_ADDR_W-1:0] address,
                            input logic [APB_DATA_W-1:0] data,
                            output logic [APB_DATA_W-1:0] read_data, output bit error);
  int unsigned waited = 0;
  int unsigned limit;
  limit = wait_limit(write, address);
  @(posedge clk);
  #(DRIVE_DELAY);
  paddr = address;
  pwrite = write;
  pwdata = data;
  pstrb = write ? 4'hF : 4'h0;
  psel = 1'b1;
  penable = 1'b0;
  @(posedge clk);
  #(DRIVE_DELAY);
  penable = 1'b1;
  forever begin
    @(negedge clk);
    if (pready === 1'b1) break;
    if (pready !== 1'b0) fail($sformatf("APB %h: pready is %b", address, pready));
    if (++waited > limit) begin
      fail($sformatf("APB %h: no pready after %0d wait states, %0d allowed", address, waited, limit
           ));
      break;
    end
  end
  read_data = prdata;
  error = pslverr;
  @(posedge clk);
  #(DRIVE_DELAY);
  psel = 1'b0;
  penable = 1'b0;
endtask

task automatic apb_write(input logic [APB_ADDR_W-1:0] address, input logic [APB_DATA_W-1:0] data);
  logic [APB_DATA_W-1:0] ignored;
  bit error;
  apb_transfer(1'b1, address, data, ignored, error);
  if (error !== 1'b0) fail($sformatf("APB write %h data %h: pslverr %b", address, data, error));
endtask

task automatic apb_read(input logic [APB_ADDR_W-1:0] address, output logic [APB_DATA_W-1:0] data);
  bit error;
  apb_transfer(1'b0, address, '0, data, error);
  if (error !== 1'b0) fail($sformatf("APB read %h: pslverr %b", address, error));
  if ($isunknown(data)) fail($sformatf("APB read %h: data %h unknown", address, data));
endtask

task automatic expect_register(input logic [APB_ADDR_W-1:0] address, input string name,
                               input logic [APB_DATA_W-1:0] expected);
  logic [APB_DATA_W-1:0] data;
  apb_read(address, data);
  if (data !== expected) fail($sformatf("%s reads %h, expected %h", name, data, expected));
endtask
