// Registered local time and gating policy from the power unit
interface nat_power_if;
  import nat_pkg::*;

  // Local time one cycle after the input, and its count of wraps
  timestamp_t now;
  epoch_t now_epoch;

  // Clock gates pass the clock whenever this is high
  logic gate_force;

  // Settings written through the registers
  logic gate_enable;
  logic gate_test;
  logic [SWEEP_INTERVAL_W-1:0] sweep_interval;

  modport power(
      output now,
      output now_epoch,
      output gate_force,
      input gate_enable,
      input gate_test,
      input sweep_interval
  );

  modport regs(
      input gate_force,
      output gate_enable,
      output gate_test,
      output sweep_interval
  );

  modport unit(input now, input now_epoch, input gate_force);

endinterface
