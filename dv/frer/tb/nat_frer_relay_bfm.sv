// Relay model: sends queued descriptors over the ingress handshake
`timescale 1ps / 1ps
module nat_frer_relay_bfm
  import nat_frer_pkg::*;
(
    input  logic                   clk,
    input  longint unsigned        cycle,
    output logic                   in_valid,
    input  logic                   in_ready,
    output nat_frer_pkg::payload_t in_payload
);

  nat_frer_tb_pkg::relay_item_t pending[$];
  nat_tb_common_pkg::nat_random rng = new(13);
  int unsigned idle_percent = 0;
  longint unsigned sent = 0;
  bit busy = 1'b0;

  // A test forces in_valid for a moment. Driven through a continuous assignment,
  // it returns to the relay's value on release in every simulator, where Verilator
  // would otherwise keep the forced value until the next assignment.
  logic valid;

  assign in_valid = valid;

  initial begin
    valid      = 1'b0;
    in_payload = '0;
  end

  function void push(nat_frer_tb_pkg::relay_item_t item);
    pending.push_back(item);
  endfunction

  function bit idle();
    return pending.size() == 0 && !busy;
  endfunction

  function void drop_all();
    pending.delete();
  endfunction

  task automatic wait_idle();
    while (!idle()) @(posedge clk);
  endtask

  // Driver. The descriptor is held until the edge that samples in_ready high.
  initial begin
    nat_frer_tb_pkg::relay_item_t item;
    forever begin
      if (pending.size() == 0) begin
        @(posedge clk);
        #1;
      end else begin
        busy = 1'b1;
        item = pending.pop_front();
        repeat (item.delay) begin
          @(posedge clk);
          #1;
        end
        while (cycle < item.not_before || (idle_percent != 0 && rng.percent(
            idle_percent
        ))) begin
          @(posedge clk);
          #1;
        end
        valid      = 1'b1;
        in_payload = item.payload;
        do @(posedge clk); while (!in_ready);
        sent++;
        #1;
        if (pending.size() == 0 || pending[0].delay != 0 || pending[0].not_before > cycle ||
            idle_percent != 0) begin
          valid = 1'b0;
        end
        busy = 1'b0;
      end
    end
  end

endmodule
