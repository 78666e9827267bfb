// Power figures: clock-gate and RAM activity over a measurement window
`timescale 1ps / 1ps
/* verilator lint_off DECLFILENAME */
package nat_power_monitor_pkg;

  // Registers of the release-size design as counted by synthesis (make synth, full-size
  // build with the RAM macros), so RAM arrays over 4,096 bits are not in it
  localparam longint unsigned DesignFlops = 36044;

  // Arrays over 4,096 bits are SRAMs, smaller wrappers are built from flops
  localparam longint unsigned SramMinBits = 4097;

  // Only the release-size instance counts; the bench may hold others in reset
  localparam string Scope = "nat_tb.dut.";

  localparam real FlopEnableTarget = 12.0;
  localparam real SramSelectTarget = 5.0;

  typedef enum int {
    KindGate,
    KindSinglePort,
    KindTwoPort
  } kind_e;

  bit measuring = 1'b0;
  longint unsigned window_cycles = 0;

  // One entry per bound probe
  string names[$];
  kind_e kinds[$];
  longint unsigned weights[$];
  longint unsigned active_cycles[$];
  longint unsigned unknown_cycles[$];

  int unsigned outside_probes = 0;

  function automatic int register_probe(string name, kind_e kind, longint unsigned weight);
    if (name.len() <= Scope.len() || name.substr(0, Scope.len() - 1) != Scope) begin
      outside_probes++;
      return -1;
    end
    names.push_back(name);
    kinds.push_back(kind);
    weights.push_back(weight);
    active_cycles.push_back(0);
    unknown_cycles.push_back(0);
    return names.size() - 1;
  endfunction

  function automatic void sample (int id, logic active);
    if (!measuring) return;
    if (active === 1'b1) active_cycles[id]++;
    else if (active !== 1'b0) unknown_cycles[id]++;
  endfunction

  // Window control, called on a falling edge so every probe sees the same rising edges
  function automatic void start();
    foreach (active_cycles[i]) begin
      active_cycles[i]  = 0;
      unknown_cycles[i] = 0;
    end
    window_cycles = 0;
    measuring = 1'b1;
  endfunction

  function automatic void stop();
    measuring = 1'b0;
  endfunction

  function automatic void tick();
    if (measuring) window_cycles++;
  endfunction

  // Instance path of the wrapper that holds a probe, from inside the block under test
  function automatic string short_name(string path);
    int last_dot;
    int first;
    last_dot = path.len();
    for (int i = path.len() - 1; i >= 0; i--) begin
      if (path[i] == ".") begin
        last_dot = i;
        break;
      end
    end
    first = Scope.len();
    return path.substr(first, last_dot - 1);
  endfunction

  function automatic string metric_name(string path);
    string name;
    name = short_name(path);
    foreach (name[i]) if (name[i] == "." || name[i] == "[" || name[i] == "]") name[i] = "_";
    return name;
  endfunction

  function automatic real percent(longint unsigned part, longint unsigned whole);
    return (whole == 0) ? 0.0 : 100.0 * real'(part) / real'(whole);
  endfunction

  function automatic int unsigned count_kind(kind_e kind);
    int unsigned count = 0;
    foreach (kinds[i]) if (kinds[i] == kind) count++;
    return count;
  endfunction

  // Prints both figures and returns the number of problems found: a missed target, an
  // unknown enable, or a gate count that does not fit the synthesis count
  function automatic int unsigned report();
    int unsigned problems;
    longint unsigned gated_flops;
    longint unsigned ungated_flops;
    real active_flop_cycles;
    real flop_fraction;
    real fraction;
    real worst_sram;
    int unsigned sram_count;
    longint unsigned small_bits;

    problems = 0;
    if (window_cycles == 0) begin
      $display("TB ERROR: power window is empty");
      return 1;
    end

    // Flop enable fraction
    gated_flops = 0;
    active_flop_cycles = 0.0;
    foreach (names[i]) begin
      if (kinds[i] != KindGate) continue;
      gated_flops += weights[i];
      active_flop_cycles += real'(weights[i]) * real'(active_cycles[i]);
      $display("INFO power bank %s: %0d flops, enabled %0.3f %% of cycles", short_name(names[i]),
               weights[i], percent(active_cycles[i], window_cycles));
    end
    if (gated_flops > DesignFlops) begin
      $display("TB ERROR: clock gates hold %0d flops, more than the %0d of the design",
               gated_flops, DesignFlops);
      problems++;
      ungated_flops = 0;
    end else begin
      ungated_flops = DesignFlops - gated_flops;
    end
    active_flop_cycles += real'(ungated_flops) * real'(window_cycles);
    flop_fraction = 100.0 * active_flop_cycles / (real'(DesignFlops) * real'(window_cycles));
    $display("INFO power probes: %0d in %s, %0d in other instances left out", names.size(), Scope,
             outside_probes);
    $display("INFO power flops: %0d in the design, %0d behind %0d gates, %0d ungated, %0d cycles",
             DesignFlops, gated_flops, count_kind(KindGate), ungated_flops, window_cycles);
    $display("METRIC flop_enable_fraction %0.3f %% target <= 12", flop_fraction);
    if (flop_fraction > FlopEnableTarget) begin
      $display("TB ERROR: flop enable fraction %0.3f %% over the target", flop_fraction);
      problems++;
    end

    // RAM select fractions
    worst_sram = 0.0;
    sram_count = 0;
    small_bits = 0;
    foreach (names[i]) begin
      if (kinds[i] == KindGate) continue;
      fraction = percent(active_cycles[i], window_cycles);
      if (weights[i] >= SramMinBits) begin
        sram_count++;
        if (fraction > worst_sram) worst_sram = fraction;
        $display("INFO power SRAM %s: %0d bits, selected %0.3f %% of cycles", short_name(names[i]),
                 weights[i], fraction);
        $display("METRIC sram_select_fraction_%s %0.3f %% target <= 5", metric_name(names[i]),
                 fraction);
        if (fraction > SramSelectTarget) begin
          $display("TB ERROR: SRAM %s selected on %0.3f %% of cycles", short_name(names[i]),
                   fraction);
          problems++;
        end
      end else begin
        small_bits += weights[i];
        $display("INFO power flop array %s: %0d bits, selected %0.3f %% of cycles (not an SRAM)",
                 short_name(names[i]), weights[i], fraction);
      end
    end
    if (sram_count == 0) begin
      $display("TB ERROR: no SRAM wrapper seen by the power monitor");
      problems++;
    end
    $display("METRIC sram_select_fraction_max %0.3f %% target <= 5", worst_sram);
    $display("INFO power RAM wrappers: %0d SRAMs, %0d bits in smaller flop arrays", sram_count,
             small_bits);

    foreach (names[i]) begin
      if (unknown_cycles[i] != 0) begin
        $display("TB ERROR: %s enable unknown on %0d measured cycles", short_name(names[i]),
                 unknown_cycles[i]);
        problems++;
      end
    end
    return problems;
  endfunction

endpackage

// Probe bound into every clock gate and RAM wrapper
module nat_power_monitor #(
    parameter nat_power_monitor_pkg::kind_e KIND = nat_power_monitor_pkg::KindGate,
    parameter int unsigned WEIGHT = 1
) (
    input logic clk,
    input logic active
);

  int id;

  // Idle outside the window, so the probes cost nothing in other tests
  initial begin
    id = nat_power_monitor_pkg::register_probe($sformatf("%m"), KIND, WEIGHT);
    if (id >= 0) begin
      forever begin
        wait (nat_power_monitor_pkg::measuring);
        @(posedge clk);
        nat_power_monitor_pkg::sample (id, active);
      end
    end
  end

endmodule

bind nat_clock_gate nat_power_monitor #(
    .KIND  (nat_power_monitor_pkg::KindGate),
    .WEIGHT(FLOPS)
) power_monitor (
    .clk(clk),
    .active(enable | force_on)
);

bind nat_ram_sp nat_power_monitor #(
    .KIND  (nat_power_monitor_pkg::KindSinglePort),
    .WEIGHT(DEPTH * WIDTH)
) power_monitor (
    .clk(clk),
    .active(select)
);

bind nat_ram_1r1w nat_power_monitor #(
    .KIND  (nat_power_monitor_pkg::KindTwoPort),
    .WEIGHT(DEPTH * WIDTH)
) power_monitor (
    .clk(clk),
    .active(read_enable | write_enable)
);
/* verilator lint_on DECLFILENAME */
