// Shared types and helpers of the top-level testbench
package nat_tb_pkg;

  // Time units in local-time LSB (2^-16 ns)
  localparam longint unsigned NS = 64'd65536;
  localparam longint unsigned US = 64'd1000 * NS;
  localparam longint unsigned MS = 64'd1000 * US;
  localparam longint unsigned SECOND = 64'd1000 * MS;

  // One 480 MHz cycle is 2.0833 ns, rounded down to a whole number of LSB
  localparam longint unsigned TIME_STEP = 64'd136533;

  // Line rates in tenths of an LSB per bit, so both rates are whole numbers
  localparam longint unsigned TENTHS_PER_BIT_10G = 64'd65536;
  localparam longint unsigned TENTHS_PER_BIT_1G = 64'd655360;
  localparam longint unsigned CYCLE_TENTHS = 64'd10 * TIME_STEP;

  // Preamble, start delimiter and inter-frame gap
  localparam int unsigned FRAME_OVERHEAD = 20;

  typedef struct {
    bit [15:0] buffer;
    int unsigned length;
    int unsigned stream;
    int unsigned ingress;
    int unsigned egress;
    bit cls;
    longint unsigned arrival;
    int unsigned delay;
  } descriptor_t;

  typedef struct {
    int unsigned port;
    bit cls;
    bit [15:0] buffer;
    int unsigned length;
    int unsigned stream;
    bit [47:0] eligibility;
    longint unsigned now;
    longint unsigned cycle;
  } offer_record_t;

  // Deterministic generator, so a seed gives the same run in every simulator
  class nat_random;
    longint unsigned state;

    function new(longint unsigned seed = 1);
      set_seed(seed);
    endfunction

    function void set_seed(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 1;
      void'(next64());
    endfunction

    function longint unsigned next64();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state;
    endfunction

    function int unsigned next();
      return int'(next64() >> 32);
    endfunction

    // Uniform in [0, bound)
    function int unsigned below(int unsigned bound);
      if (bound == 0) return 0;
      return int'((next64() >> 32) % bound);
    endfunction

    // Uniform in [low, high]
    function int unsigned range(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    function bit percent(int unsigned chance);
      return below(100) < chance;
    endfunction
  endclass

endpackage
