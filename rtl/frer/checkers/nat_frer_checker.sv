// Assertions on the FRER engine's descriptor flow: exactly once, order, latency
module nat_frer_checker #(
    localparam int unsigned LIST_DEPTH = nat_frer_pkg::PASS_DEPTH,
    localparam int unsigned LIST_W = $clog2(LIST_DEPTH),
    localparam int unsigned COUNT_W = $clog2(LIST_DEPTH + 1),
    localparam int unsigned AGE_W = 5
) (
    input logic clk,
    input logic rst_n,

    // Relay
    input logic in_valid,
    input logic in_ready,
    input nat_frer_pkg::buffer_t in_buffer,

    // Frame tokens out of the slot arbiter, verdicts into the output
    input logic token_valid,
    input logic token_frame,
    input logic verdict_valid,
    input logic verdict_frame,
    input logic verdict_discard,

    // Outputs
    input logic pass_valid,
    input logic pass_ready,
    input nat_frer_pkg::buffer_t pass_buffer,
    input logic release_valid,
    input logic release_ready,
    input nat_frer_pkg::buffer_t release_buffer
);

  import nat_frer_pkg::*;

  localparam int unsigned LATENCY_BOUND = 24;
  localparam logic [AGE_W-1:0] AGE_LIMIT = '1;

  // Every list below is bounded by the reservations: a descriptor without a
  // verdict holds one entry of each output, one with a verdict one of its own
  if (PASS_DEPTH != RELEASE_DEPTH || INGRESS_DEPTH > LIST_DEPTH || LATENCY_BOUND >= 2 ** AGE_W - 1)
  begin : g_size_check
    $error("nat_frer_checker: list depth or age width too small");
  end

  // One admitted descriptor. Age counts cycles since admission, saturating. A
  // timed bit stays set while the descriptor found the ingress FIFO and that
  // output's FIFO empty at admission and the output has been ready since.
  typedef struct packed {
    buffer_t buffer;
    logic [AGE_W-1:0] age;
    logic pass_timed;
    logic release_timed;
  } entry_t;

  typedef entry_t [LIST_DEPTH-1:0] list_t;

  logic accept;
  logic token;
  logic verdict;
  logic pass_push;
  logic release_push;
  logic pass_pop;
  logic release_pop;

  assign accept = in_valid && in_ready;
  assign token = token_valid && token_frame;
  assign verdict = verdict_valid && verdict_frame;
  assign pass_push = verdict && !verdict_discard;
  assign release_push = verdict && verdict_discard;
  assign pass_pop = pass_valid && pass_ready;
  assign release_pop = release_valid && release_ready;

  function automatic entry_t aged(entry_t entry, logic pass_held, logic release_held);
    entry_t next;
    next = entry;
    if (entry.age != AGE_LIMIT) next.age = entry.age + 1'b1;
    next.pass_timed = entry.pass_timed && pass_held;
    next.release_timed = entry.release_timed && release_held;
    return next;
  endfunction

  function automatic logic in_list(logic [LIST_W-1:0] slot, logic [LIST_W-1:0] first,
                                   logic [COUNT_W-1:0] count);
    return COUNT_W'(LIST_W'(slot - first)) < count;
  endfunction

  // Admitted descriptors in arrival order: waiting for their verdict, then
  // owed to the pass or the release output
  list_t open_list;
  list_t pass_list;
  list_t release_list;
  logic [LIST_W-1:0] open_first;
  logic [LIST_W-1:0] pass_first;
  logic [LIST_W-1:0] release_first;
  logic [COUNT_W-1:0] open_count;
  logic [COUNT_W-1:0] pass_count;
  logic [COUNT_W-1:0] release_count;

  // Descriptors in the ingress FIFO, and frame tokens without a verdict
  logic [COUNT_W-1:0] waiting_count;
  logic [COUNT_W-1:0] issued_count;

  // A frame token leaves the arbiter one cycle after its pop, so the FIFO is
  // empty when the only waiting descriptor is the one whose token leaves now
  logic quiet;
  entry_t arriving;
  entry_t decided;

  assign quiet = waiting_count == COUNT_W'(token);
  assign arriving.buffer = in_buffer;
  assign arriving.age = AGE_W'(1);
  assign arriving.pass_timed = quiet && pass_count == '0 && pass_ready;
  assign arriving.release_timed = quiet && release_count == '0 && release_ready;
  assign decided = aged(open_list[open_first], pass_ready, release_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_first <= '0;
      pass_first <= '0;
      release_first <= '0;
      open_count <= '0;
      pass_count <= '0;
      release_count <= '0;
      waiting_count <= '0;
      issued_count <= '0;
    end else begin
      for (int slot = 0; slot < LIST_DEPTH; slot++) begin
        open_list[slot] <= aged(open_list[slot], pass_ready, release_ready);
        pass_list[slot] <= aged(pass_list[slot], pass_ready, release_ready);
        release_list[slot] <= aged(release_list[slot], pass_ready, release_ready);
      end

      if (accept) open_list[LIST_W'(open_first+LIST_W'(open_count))] <= arriving;
      if (verdict) open_first <= open_first + 1'b1;
      open_count <= open_count + COUNT_W'(accept) - COUNT_W'(verdict);

      if (pass_push) pass_list[LIST_W'(pass_first+LIST_W'(pass_count))] <= decided;
      if (pass_pop) pass_first <= pass_first + 1'b1;
      pass_count <= pass_count + COUNT_W'(pass_push) - COUNT_W'(pass_pop);

      if (release_push) release_list[LIST_W'(release_first+LIST_W'(release_count))] <= decided;
      if (release_pop) release_first <= release_first + 1'b1;
      release_count <= release_count + COUNT_W'(release_push) - COUNT_W'(release_pop);

      waiting_count <= waiting_count + COUNT_W'(accept) - COUNT_W'(token);
      issued_count  <= issued_count + COUNT_W'(token) - COUNT_W'(verdict);
    end
  end

  // Descriptors past the latency bound while their output was ready. One
  // without a verdict counts only when it would be late on either output.
  logic [LIST_DEPTH-1:0] open_late;
  logic [LIST_DEPTH-1:0] pass_late;
  logic [LIST_DEPTH-1:0] release_late;

  always_comb begin
    for (int slot = 0; slot < LIST_DEPTH; slot++) begin
      open_late[slot] = in_list(LIST_W'(slot), open_first, open_count) && open_list[slot].age >
          AGE_W'(LATENCY_BOUND) && open_list[slot].pass_timed && open_list[slot].release_timed;
      pass_late[slot] = in_list(LIST_W'(slot), pass_first, pass_count) &&
          pass_list[slot].age > AGE_W'(LATENCY_BOUND) && pass_list[slot].pass_timed;
      release_late[slot] = in_list(LIST_W'(slot), release_first, release_count) &&
          release_list[slot].age > AGE_W'(LATENCY_BOUND) && release_list[slot].release_timed;
    end
  end

  // The covers read one timed bit of each
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t pass_oldest;
  entry_t release_oldest;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pass_oldest = pass_list[pass_first];
  assign release_oldest = release_list[release_first];

  // Exactly once, in order
  a_token_admitted :
  assert property (@(posedge clk) disable iff (!rst_n) !token || waiting_count != '0)
  else $error("nat_frer: frame token without an admitted descriptor waiting");

  a_verdict_issued :
  assert property (@(posedge clk) disable iff (!rst_n) !verdict || issued_count != '0)
  else $error("nat_frer: verdict without a frame token in the pipelines");

  a_pass_owed :
  assert property (@(posedge clk) disable iff (!rst_n) !pass_pop || pass_count != '0)
  else $error("nat_frer: pass transfer with no passed descriptor owed");

  a_pass_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pass_pop || pass_buffer == pass_oldest.buffer)
  else
    $error(
        "nat_frer: pass transfer of buffer %0h, oldest owed is %0h", pass_buffer, pass_oldest.buffer
    );

  a_release_owed :
  assert property (@(posedge clk) disable iff (!rst_n) !release_pop || release_count != '0)
  else $error("nat_frer: release transfer with no discarded descriptor owed");

  a_release_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !release_pop || release_buffer == release_oldest.buffer)
  else
    $error(
        "nat_frer: release transfer of buffer %0h, oldest owed is %0h",
        release_buffer,
        release_oldest.buffer
    );

  a_list_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_count <= COUNT_W'(LIST_DEPTH) && pass_count <= COUNT_W'(PASS_DEPTH)
      && release_count <= COUNT_W'(RELEASE_DEPTH))
  else $error("nat_frer: more descriptors owed to an output, or waiting, than its entries");

  // Each admission takes one entry of each output, so at most 31 descriptors
  // are ever outstanding and the two outputs never fill at once
  a_reservations :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(open_count) + 32'(pass_count) + 32'(release_count) < PASS_DEPTH + RELEASE_DEPTH)
  else $error("nat_frer: more descriptors outstanding than the reservations allow");

  // Latency
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_late == '0 && pass_late == '0 && release_late == '0)
  else
    $error(
        "nat_frer: descriptor not at its ready output %0d cycles after admission", LATENCY_BOUND
    );

  // Each output full, a pass ahead of an older release, the latency case on
  // each output with the other one stalled
  c_pass_full :
  cover property (@(posedge clk) disable iff (!rst_n) pass_count == COUNT_W'(PASS_DEPTH));

  c_release_full :
  cover property (@(posedge clk) disable iff (!rst_n) release_count == COUNT_W'(RELEASE_DEPTH));

  c_pass_overtakes :
  cover property (@(posedge clk) disable iff (!rst_n)
      pass_pop && release_count != '0 && release_oldest.age > pass_oldest.age);

  c_latency_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      pass_pop && pass_oldest.pass_timed && release_valid && !release_ready);

  c_latency_release :
  cover property (@(posedge clk) disable iff (!rst_n)
      release_pop && release_oldest.release_timed && pass_valid && !pass_ready);

endmodule

bind nat_frer nat_frer_checker u_frer_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_buffer(in_buffer),
    .token_valid(member_tokens.valid),
    .token_frame(member_tokens.token.frame),
    .verdict_valid(verdicts.valid),
    .verdict_frame(verdicts.token.frame),
    .verdict_discard(verdicts.result.discard),
    .pass_valid(pass_valid),
    .pass_ready(pass_ready),
    .pass_buffer(pass_buffer),
    .release_valid(release_valid),
    .release_ready(release_ready),
    .release_buffer(release_buffer)
);
