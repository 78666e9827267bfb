// Reset of the gate-level netlist from unknown flop and RAM state
module nat_netlist_tb;
  timeunit 1ns / 1ps;

  import nat_pkg::*;

  // Size of the layout build, given again when the netlist is simulated
  parameter int unsigned PORTS = 1;
  parameter int unsigned STREAMS = 32;
  parameter int unsigned RESET_CYCLES = 4;
  parameter int unsigned CHECK_CYCLES = 64;

  localparam int unsigned NUM_OFFERS = PORTS * NUM_CLASSES;
  localparam int unsigned PORT_W = width_of(PORTS);
  localparam int unsigned STREAM_W = width_of(STREAMS);
  localparam realtime PERIOD = 2083ps;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  timestamp_t local_time = '0;

  logic [APB_ADDR_W-1:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  logic in_valid = 1'b0;
  logic in_ready;
  buffer_t in_buffer = '0;
  length_t in_length = '0;
  logic [STREAM_W-1:0] in_stream = '0;
  logic [PORT_W-1:0] in_ingress_port = '0;
  logic [PORT_W-1:0] in_egress_port = '0;
  logic in_class = 1'b0;
  timestamp_t in_arrival_time = '0;

  logic [NUM_OFFERS-1:0] offer_valid;
  logic [NUM_OFFERS-1:0] offer_ready = '0;
  logic [NUM_OFFERS*BUFFER_W-1:0] offer_buffer;
  logic [NUM_OFFERS*LENGTH_W-1:0] offer_length;
  logic [NUM_OFFERS*STREAM_W-1:0] offer_stream;
  logic [NUM_OFFERS*TIME_W-1:0] offer_eligibility_time;

  logic release_valid;
  logic release_ready = 1'b0;
  buffer_t release_buffer;

  int unsigned errors = 0;

  nat_ats dut (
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

  always #(PERIOD / 2) clk = ~clk;

  always @(posedge clk) local_time <= local_time + timestamp_t'(1);

  // Control outputs, sampled just before each rising edge
  task automatic check_outputs(input string phase, input bit in_reset);
    logic [4+NUM_OFFERS-1:0] control;
    control = {in_ready, release_valid, pready, pslverr, offer_valid};
    if ($isunknown(control)) begin
      errors++;
      $error(
          "%s: control output unknown: in_ready %b release_valid %b pready %b pslverr %b offer_valid %b",
          phase, in_ready, release_valid, pready, pslverr, offer_valid);
    end else if (in_reset && control != '0) begin
      errors++;
      $error("%s: control output high in reset: %b", phase, control);
    end
  endtask

  initial begin
    // Before the first edge the data outputs must still be unknown. Known
    // values here mean the flops did not start from X, and the test proves
    // nothing.
    #1ps;
    if (!$isunknown({offer_buffer, release_buffer, prdata})) begin
      errors++;
      $error("start: data outputs are known before the first clock edge");
    end

    repeat (RESET_CYCLES) @(posedge clk);

    // Last reset cycle: outputs known and low
    @(negedge clk);
    check_outputs("reset", 1'b1);
    @(posedge clk);
    rst_n <= 1'b1;

    // First cycle out of reset accepts a descriptor
    @(negedge clk);
    check_outputs("first cycle", 1'b0);
    if (in_ready !== 1'b1) begin
      errors++;
      $error("first cycle: in_ready is %b", in_ready);
    end

    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      check_outputs("after reset", 1'b0);
    end

    if (errors == 0) $display("TEST PASSED netlist_reset");
    else $display("TEST FAILED netlist_reset: %0d checks failed", errors);
    $finish;
  end

endmodule
