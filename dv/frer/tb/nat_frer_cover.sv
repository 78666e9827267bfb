// Cover points of the FRER engine test plan, bound into the top-level testbench
`timescale 1ps / 1ps
module nat_frer_cover
  import nat_frer_pkg::*;
  import nat_frer_model_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input longint unsigned                  cycle,
    input timestamp_t                       local_time,
    input logic            [APB_ADDR_W-1:0] paddr,
    input logic                             psel,
    input logic                             penable,
    input logic                             pwrite,
    input logic            [APB_DATA_W-1:0] pwdata,
    input logic            [APB_DATA_W-1:0] prdata,
    input logic                             pready,
    input logic                             pslverr,
    input logic                             in_valid,
    input logic                             in_ready,
    input logic                             pass_valid,
    input logic                             pass_ready,
    input logic                             release_valid,
    input logic                             release_ready,
    input reason_e                          release_reason,
    input logic                             irq
);

  localparam longint unsigned TICK_SPAN = 64'd1 << TICK_W;

  // Cycle-level events
  logic pass_transfer;
  logic release_transfer;
  logic apb_done;
  logic previous_rst_n = 1'b0;
  logic previous_in_valid = 1'b0;
  logic previous_output_valid = 1'b0;
  logic previous_time_high = 1'b0;
  logic first_cycle;
  logic initializing = 1'b0;
  logic access_open = 1'b0;
  logic access_in_init = 1'b0;

  assign pass_transfer = rst_n && pass_valid && pass_ready;
  assign release_transfer = rst_n && release_valid && release_ready;
  assign apb_done = rst_n && psel && penable && pready;
  assign first_cycle = rst_n && !previous_rst_n;

  // Previous cycle, and initialization from the end of reset until in_ready
  // first rises
  always @(posedge clk) begin
    previous_rst_n <= rst_n;
    previous_in_valid <= in_valid;
    previous_output_valid <= pass_valid || release_valid;
    previous_time_high <= local_time[TIME_W-1];
    if (!rst_n) initializing <= 1'b1;
    else if (in_ready) initializing <= 1'b0;
    if (!rst_n || apb_done) access_open <= 1'b0;
    else if (psel && penable && !access_open) begin
      access_open <= 1'b1;
      access_in_init <= initializing;
    end
  end

  // Handshakes
  cover_ingress_stall :
  cover property (@(posedge clk) rst_n && !initializing && in_valid && !in_ready);
  cover_pass_stalled_release_flows :
  cover property (@(posedge clk) pass_valid && !pass_ready && release_transfer);
  cover_release_stalled_pass_flows :
  cover property (@(posedge clk) release_valid && !release_ready && pass_transfer);
  cover_both_outputs :
  cover property (@(posedge clk) pass_transfer && release_transfer);

  // Reset
  cover_reset_with_ingress :
  cover property (@(posedge clk) !rst_n && previous_rst_n && previous_in_valid);
  cover_reset_with_output :
  cover property (@(posedge clk) !rst_n && previous_rst_n && previous_output_valid);
  cover_apb_first_cycle :
  cover property (@(posedge clk) first_cycle && psel && !penable);

  // Verdicts at the outputs, each checked against the model
  cover_pass :
  cover property (@(posedge clk) pass_transfer);
  cover_release_duplicate :
  cover property (@(posedge clk) release_transfer && release_reason == REASON_DUPLICATE);
  cover_release_rogue :
  cover property (@(posedge clk) release_transfer && release_reason == REASON_ROGUE);
  cover_release_tagless :
  cover property (@(posedge clk) release_transfer && release_reason == REASON_TAGLESS);
  cover_release_member :
  cover property (@(posedge clk) release_transfer && release_reason == REASON_MEMBER);

  // Time
  cover_local_time_wrap :
  cover property (@(posedge clk) rst_n && previous_time_high && !local_time[TIME_W-1]);

  // Decisions of the model, read after the testbench monitor has run at the
  // rising edge. The model evaluates each frame some cycles after its transfer,
  // so we follow the oldest frame it has not evaluated yet and compare its rows
  // just before and just after.
  logic bypass = 1'b0;
  logic out_of_order = 1'b0;
  logic lost = 1'b0;
  logic take_any_pass = 1'b0;
  logic match_pass = 1'b0;
  logic match_duplicate = 1'b0;
  logic tagless_pass = 1'b0;
  logic window_upper_inside = 1'b0;
  logic window_upper_rogue = 1'b0;
  logic window_lower_inside = 1'b0;
  logic window_lower_rogue = 1'b0;
  logic sequence_wrap = 1'b0;
  logic timeout_member_frame = 1'b0;
  logic timeout_compound_frame = 1'b0;
  logic latent_test_frame = 1'b0;
  logic latent_rebase = 1'b0;
  logic latent_raised = 1'b0;
  logic tick_wrap = 1'b0;

  bit following = 1'b0;
  frame_record_t followed;
  model_row_t member_before;
  model_row_t compound_before;
  longint unsigned bypass_seen = 0;
  longint unsigned generated_seen = 0;
  longint unsigned tick_seen = 0;

  function automatic bit frame_waiting(nat_frer_model model, frame_record_t record);
    foreach (model.queue[i]) begin
      if (model.queue[i].kind == EVENT_FRAME && model.queue[i].frame.index == record.index)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit next_frame(nat_frer_model model, output frame_record_t record);
    foreach (model.queue[i]) begin
      if (model.queue[i].kind == EVENT_FRAME) begin
        record = model.queue[i].frame;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit row_counted(bit [31:0] old_count, bit [31:0] new_count);
    return new_count != old_count && new_count - old_count < 32'd1024;
  endfunction

  always @(negedge clk) begin
    nat_frer_model model;
    model = nat_frer_tb.model;
    bypass <= 1'b0;
    out_of_order <= 1'b0;
    lost <= 1'b0;
    take_any_pass <= 1'b0;
    match_pass <= 1'b0;
    match_duplicate <= 1'b0;
    tagless_pass <= 1'b0;
    window_upper_inside <= 1'b0;
    window_upper_rogue <= 1'b0;
    window_lower_inside <= 1'b0;
    window_lower_rogue <= 1'b0;
    sequence_wrap <= 1'b0;
    timeout_member_frame <= 1'b0;
    timeout_compound_frame <= 1'b0;
    latent_test_frame <= 1'b0;
    latent_rebase <= 1'b0;
    latent_raised <= 1'b0;
    tick_wrap <= 1'b0;
    if (!rst_n || model == null || model.hypotheses.size() == 0) begin
      following <= 1'b0;
      bypass_seen <= 0;
      generated_seen <= 0;
      tick_seen <= 0;
    end else begin
      payload_t payload;
      int unsigned member_index;
      int unsigned compound_index;
      bit tracking;
      frame_record_t record;

      // Counts of the model
      if (model.bypassed() > bypass_seen) bypass <= 1'b1;
      if (model.events_generated() > generated_seen) latent_raised <= 1'b1;
      if (model.tick_now / TICK_SPAN > tick_seen / TICK_SPAN) tick_wrap <= 1'b1;
      bypass_seen <= model.bypassed();
      generated_seen <= model.events_generated();
      tick_seen <= model.tick_now;

      tracking = following;
      payload = followed.payload;
      member_index = int'(payload.member) % model.num_members;
      compound_index = int'(payload.compound) % model.num_compounds;
      if (following && !frame_waiting(model, followed)) begin
        model_row_t member_after;
        model_row_t compound_after;
        bit member_touched;
        bit compound_touched;
        bit member_due;
        bit compound_due;
        bit test_due;
        bit rebased;
        bit member_out_of_order;
        bit compound_out_of_order;
        bit member_lost;
        bit compound_lost;
        int delta;
        int length;
        member_after = model.row(1'b0, member_index);
        compound_after = model.row(1'b1, compound_index);
        member_touched = payload.member_valid && member_before.enable;
        compound_touched = payload.compound_valid && compound_before.enable &&
            compound_after.passed + compound_after.discarded !=
            compound_before.passed + compound_before.discarded;

        // Timeouts and latent work that the frame applied
        member_due = member_touched && timeout_due(member_before, followed.tick);
        compound_due = compound_touched && timeout_due(compound_before, followed.tick);
        test_due = compound_touched && latent_on(compound_before) &&
            followed.tick >= compound_before.test_deadline;
        if (member_due && row_counted(member_before.resets, member_after.resets))
          timeout_member_frame <= 1'b1;
        if (compound_due && row_counted(compound_before.resets, compound_after.resets))
          timeout_compound_frame <= 1'b1;
        if (test_due && compound_after.test_deadline != compound_before.test_deadline)
          latent_test_frame <= 1'b1;
        rebased = row_counted(compound_before.latent_resets, compound_after.latent_resets);
        if (compound_touched && rebased) latent_rebase <= 1'b1;

        // Counters of the recovery rules
        member_out_of_order = row_counted(member_before.out_of_order, member_after.out_of_order);
        compound_out_of_order =
            row_counted(compound_before.out_of_order, compound_after.out_of_order);
        if ((member_touched && member_out_of_order) || (compound_touched && compound_out_of_order))
          out_of_order <= 1'b1;
        member_lost   = row_counted(member_before.lost, member_after.lost);
        compound_lost = row_counted(compound_before.lost, compound_after.lost);
        if ((member_touched && member_lost) || (compound_touched && compound_lost)) lost <= 1'b1;

        // The compound function's own update, from the row it started from
        if (compound_touched && !compound_due) begin
          delta  = int'($signed(16'(payload.sequence_number - compound_before.recovery_sequence)));
          length = int'(compound_before.history_length);
          if (!payload.sequence_valid) begin
            if (row_counted(compound_before.passed, compound_after.passed)) tagless_pass <= 1'b1;
          end else if (compound_before.take_any) begin
            if (row_counted(compound_before.passed, compound_after.passed)) take_any_pass <= 1'b1;
          end else if (compound_before.algorithm) begin
            if (row_counted(compound_before.passed, compound_after.passed)) match_pass <= 1'b1;
            else match_duplicate <= 1'b1;
          end else begin
            if (delta == length - 1) window_upper_inside <= 1'b1;
            if (delta == length) window_upper_rogue <= 1'b1;
            if (delta == 1 - length) window_lower_inside <= 1'b1;
            if (delta == -length) window_lower_rogue <= 1'b1;
            if (delta > 0 && payload.sequence_number < compound_before.recovery_sequence)
              sequence_wrap <= 1'b1;
          end
        end
        tracking = 1'b0;
      end else if (following) begin
        member_before   <= model.row(1'b0, member_index);
        compound_before <= model.row(1'b1, compound_index);
      end

      // The next frame to follow
      if (!tracking && next_frame(model, record)) begin
        tracking = 1'b1;
        followed <= record;
        member_before <= model.row(1'b0, int'(record.payload.member) % model.num_members);
        compound_before <= model.row(1'b1, int'(record.payload.compound) % model.num_compounds);
      end
      following <= tracking;
    end
  end

  cover_bypass :
  cover property (@(posedge clk) bypass);
  cover_out_of_order :
  cover property (@(posedge clk) out_of_order);
  cover_lost :
  cover property (@(posedge clk) lost);
  cover_take_any_pass :
  cover property (@(posedge clk) take_any_pass);
  cover_tagless_pass :
  cover property (@(posedge clk) tagless_pass);
  cover_match_pass :
  cover property (@(posedge clk) match_pass);
  cover_match_duplicate :
  cover property (@(posedge clk) match_duplicate);
  cover_window_upper_inside :
  cover property (@(posedge clk) window_upper_inside);
  cover_window_upper_rogue :
  cover property (@(posedge clk) window_upper_rogue);
  cover_window_lower_inside :
  cover property (@(posedge clk) window_lower_inside);
  cover_window_lower_rogue :
  cover property (@(posedge clk) window_lower_rogue);
  cover_sequence_wrap :
  cover property (@(posedge clk) sequence_wrap);
  cover_timeout_member_frame :
  cover property (@(posedge clk) timeout_member_frame);
  cover_timeout_compound_frame :
  cover property (@(posedge clk) timeout_compound_frame);
  cover_latent_test_frame :
  cover property (@(posedge clk) latent_test_frame);
  cover_latent_rebase :
  cover property (@(posedge clk) latent_rebase);
  cover_latent_raised :
  cover property (@(posedge clk) latent_raised);
  cover_tick_wrap :
  cover property (@(posedge clk) tick_wrap);

  // Register accesses, judged at the falling edge after the one that completed
  // them, once the monitor has handed them to the model. The refusal code is the
  // one the model gives the access.
  logic [7:0] refusal_code;
  logic [2:0] command_op;
  logic command_table;
  logic command_in_init = 1'b0;
  logic refused_read = 1'b0;
  logic tick_period_written = 1'b0;
  logic overflow_read = 1'b0;
  logic overflow_cleared = 1'b0;
  logic event_popped = 1'b0;
  logic event_from_sweep = 1'b0;
  logic timeout_sweep = 1'b0;
  logic latent_sweep = 1'b0;

  logic completed = 1'b0;
  logic completed_in_init;
  logic completed_write;
  logic completed_error;
  logic [APB_ADDR_W-1:0] completed_address;
  logic [APB_DATA_W-1:0] completed_wdata;
  logic [APB_DATA_W-1:0] completed_rdata;

  always @(posedge clk) begin
    completed <= apb_done;
    if (apb_done) begin
      completed_in_init <= access_in_init;
      completed_write   <= pwrite;
      completed_error   <= pslverr;
      completed_address <= paddr;
      completed_wdata   <= pwdata;
      completed_rdata   <= prdata;
    end
  end

  function automatic logic [7:0] lowest_code(logic [15:0] codes);
    for (int code = 1; code < 16; code++) if (codes[code]) return 8'(code);
    return 8'd0;
  endfunction

  // The model's row of a read command's function still lacks the frames of the
  // last few cycles, but a due deadline a whole sweep interval past, plus that
  // margin, has surely been met by a sweep
  function automatic bit swept_long_ago(nat_frer_model model, longint unsigned deadline);
    longint unsigned due_cycle;
    due_cycle = model.cycle_of_tick(deadline);
    return due_cycle != NEVER && due_cycle + SWEEP_CYCLES + SETTLE_CYCLES + HORIZON < cycle;
  endfunction

  function automatic bit frame_queued(nat_frer_model model, int unsigned index);
    foreach (model.queue[i]) begin
      if (model.queue[i].kind == EVENT_FRAME && model.queue[i].frame.payload.compound_valid &&
          int'(model.queue[i].frame.payload.compound) % model.num_compounds == index)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  covergroup refusals;
    code_point: coverpoint refusal_code {
      bins history_range = {ERROR_HISTORY_RANGE};
      bins paths_range = {ERROR_PATHS_RANGE};
      bins period_zero = {ERROR_PERIOD_ZERO};
      bins latent_period_short = {ERROR_LATENT_PERIOD_SHORT};
      bins tick_range = {ERROR_TICK_RANGE};
      bins index_range = {ERROR_INDEX_RANGE};
      bins address = {ERROR_ADDRESS};
      bins opcode = {ERROR_OPCODE};
      bins strobe = {ERROR_STROBE};
    }
  endgroup

  covergroup commands;
    op_point: coverpoint command_op {
      bins config_op = {COMMAND_CONFIG};
      bins reset_op = {COMMAND_RESET};
      bins clear_op = {COMMAND_CLEAR};
      bins read_op = {COMMAND_READ};
    }
    table_point: coverpoint command_table {bins member = {1'b0}; bins compound = {1'b1};}
    op_table_cross: cross op_point, table_point;
  endgroup

  refusals refusals_0 = new();
  commands commands_0 = new();

  always @(negedge clk) begin
    nat_frer_model model;
    model = nat_frer_tb.model;
    command_in_init <= 1'b0;
    refused_read <= 1'b0;
    tick_period_written <= 1'b0;
    overflow_read <= 1'b0;
    overflow_cleared <= 1'b0;
    event_popped <= 1'b0;
    event_from_sweep <= 1'b0;
    timeout_sweep <= 1'b0;
    latent_sweep <= 1'b0;
    if (completed && rst_n && model != null && model.hypotheses.size() != 0) begin
      if (completed_error) begin
        refusal_code = lowest_code(model.error_choices);
        refusals_0.sample();
        refused_read <= !completed_write;
      end else if (completed_write) begin
        if (completed_address == REG_FN_COMMAND) begin
          bit compound;
          int unsigned index;
          model_row_t row;
          command_op = completed_wdata[COMMAND_OP_LSB+:3];
          command_table = completed_wdata[COMMAND_TABLE_BIT];
          commands_0.sample();
          command_in_init <= completed_in_init;
          compound = completed_wdata[COMMAND_TABLE_BIT];
          index = int'(completed_wdata[COMMAND_INDEX_LSB+:MEMBER_W]);
          row = model.row(compound, index);

          // A read of a function that only a sweep can have timed out or tested
          if (completed_wdata[COMMAND_OP_LSB+:3] == 3'(COMMAND_READ)) begin
            if (timeout_due(
                    row, model.tick_now
                ) && swept_long_ago(
                    model, row.restart_tick + 64'(row.reset_period)
                ))
              timeout_sweep <= 1'b1;
            if (compound && latent_on(
                    row
                ) && model.tick_now >= row.test_deadline && swept_long_ago(
                    model, row.test_deadline
                ))
              latent_sweep <= 1'b1;
          end
        end
        if (completed_address == REG_TICK_PERIOD) tick_period_written <= 1'b1;
        if (completed_address == REG_EVENT_CLEAR && completed_wdata[EVENT_CLEAR_OVERFLOW_BIT])
          overflow_cleared <= 1'b1;
      end else begin
        if (completed_address == REG_STATUS && completed_rdata[STATUS_EVENT_OVERFLOW_BIT])
          overflow_read <= 1'b1;
        if (completed_address == REG_COUNT_EVENT_OVERFLOW && completed_rdata != '0)
          overflow_read <= 1'b1;
        if (completed_address == REG_EVENT && completed_rdata[EVENT_VALID_BIT]) begin
          int unsigned index;
          bit raised;
          event_popped <= 1'b1;
          index  = int'(completed_rdata[EVENT_INDEX_LSB+:COMPOUND_W]);
          raised = 1'b0;
          foreach (model.hypotheses[0].events[i]) begin
            if (model.hypotheses[0].events[i].index == index &&
                model.hypotheses[0].events[i].deadline[TICK_W-1:0] == completed_rdata[TICK_W-1:0])
              raised = 1'b1;
          end

          // Neither an evaluated frame nor one still queued in the model raised it
          if (!raised && !frame_queued(model, index)) event_from_sweep <= 1'b1;
        end
      end
    end
  end

  cover_refused_read :
  cover property (@(posedge clk) refused_read);
  cover_command_in_init :
  cover property (@(posedge clk) command_in_init);
  cover_tick_period_write :
  cover property (@(posedge clk) tick_period_written);
  cover_timeout_sweep :
  cover property (@(posedge clk) timeout_sweep);
  cover_latent_test_sweep :
  cover property (@(posedge clk) latent_sweep);

  // Latent-error events
  cover_event_popped :
  cover property (@(posedge clk) event_popped);
  cover_event_from_sweep :
  cover property (@(posedge clk) event_from_sweep);
  cover_event_overflow :
  cover property (@(posedge clk) overflow_read);
  cover_overflow_cleared :
  cover property (@(posedge clk) overflow_cleared);
  cover_irq :
  cover property (@(posedge clk) rst_n && irq);

endmodule

bind nat_frer_tb nat_frer_cover cover_0 (
    .clk(clk),
    .rst_n(rst_n),
    .cycle(cycle),
    .local_time(local_time),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .pass_valid(pass_valid),
    .pass_ready(pass_ready),
    .release_valid(release_valid),
    .release_ready(release_ready),
    .release_reason(release_reason),
    .irq(irq)
);
