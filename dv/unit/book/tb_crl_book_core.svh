// ============================================================================
// tb_crl_book_core.svh
// Pre-scan, self-trade and band cases of the core
// ============================================================================

  // --------------------------------------------------------------------------
  // Follower probes
  // --------------------------------------------------------------------------

  // An op at c6 registers its progress from the context that its own
  // message's op at c10 wrote at c9, in the cycle before.
  int unsigned core_scan_follows = 0;
  int unsigned core_fill_follows = 0;

  always @(posedge clk) begin
    if (rst_n && u_match.u_pipe.op_q[6].valid && u_match.u_pipe.op_q[10].valid &&
        !u_match.u_pipe.op_q[6].from_head &&
        u_match.u_pipe.op_q[10].ctx == u_match.u_pipe.op_q[6].ctx &&
        u_match.u_pipe.op_q[10].kind == u_match.u_pipe.op_q[6].kind) begin
      if (u_match.u_pipe.op_q[6].kind == crl_match_pkg::OpScan) core_scan_follows++;
      if (u_match.u_pipe.op_q[6].kind == crl_match_pkg::OpFill) core_fill_follows++;
    end
  end

  task automatic expect_fok_end(bit filled, string what);
    if (last_expected.size() == 0) begin
      $error("%s: model gives no record", what);
      errors++;
    end else if (filled && !last_expected[last_expected.size()-1].flags.aggressor_done) begin
      $error("%s: model does not fill the FOK", what);
      errors++;
    end else if (!filled && last_expected[last_expected.size()-1].reason != RsnFokUnfilled) begin
      $error("%s: model does not kill the FOK", what);
      errors++;
    end
  endtask

  // --------------------------------------------------------------------------
  // FOK across three levels with reserve
  // --------------------------------------------------------------------------

  // Asks of 30 at MidTick, an iceberg of 30 (display 20) ahead of 5 at
  // MidTick + 1, and an iceberg of 40 (display 10) at MidTick + 2. The
  // second level has two orders, so a scan by order carries the first
  // order's hidden quantity to the level end.
  task automatic core_fok_book(int unsigned inst, int unsigned scale);
    release_message(new_order(inst, 2, SideSell, MidTick, 30 * scale));
    release_message(new_order(inst, 4, SideSell, MidTick + 1, 30 * scale, OrdIceberg, TifDay,
                              1'b0, 20 * scale));
    release_message(new_order(inst, 6, SideSell, MidTick + 1, 5 * scale));
    release_message(new_order(inst, 2, SideSell, MidTick + 2, 40 * scale, OrdIceberg, TifDay,
                              1'b0, 10 * scale));
    wait_idle();
  endtask

  task automatic test_core_fok_levels();
    crl_book_msg_t msg;
    for (int mode = StpNone; mode <= StpDecrement; mode++) begin
      for (int unsigned extra = 0; extra < 2; extra++) begin
        core_fok_book(1, 1);
        msg          = new_order(1, 0, SideBuy, MidTick + 2, 105 + extra, OrdLimit, TifFok);
        msg.stp_mode = crl_stp_e'(mode);
        release_message(msg);
        expect_fok_end(extra == 0, $sformatf("FOK of %0d in mode %0d", 105 + extra, mode));
        wait_idle();
        check_book(1);
        release_message(mass_inst_msg(1, 0, 1'b1));
        wait_idle();
      end

      // Minimum quantity reached on the last order of the second level
      core_fok_book(1, 1);
      msg          = new_order(1, 0, SideBuy, MidTick + 1, 80, OrdMinQty, TifIoc, 1'b0, 65);
      msg.stp_mode = crl_stp_e'(mode);
      release_message(msg);
      wait_idle();
      check_book(1);
      release_message(mass_inst_msg(1, 0, 1'b1));
      wait_idle();
    end

    // Totals above 2^32 across the levels
    core_fok_book(1, 50_000_000);
    release_message(new_order(1, 0, SideBuy, MidTick + 1, 32'd3_250_000_000, OrdLimit, TifFok));
    expect_fok_end(1'b1, "FOK of 3,250,000,000");
    wait_idle();
    release_message(mass_inst_msg(1, 0, 1'b1));
    wait_idle();
    core_fok_book(1, 50_000_000);
    msg          = new_order(1, 0, SideBuy, MidTick + 1, 32'd3_250_000_001, OrdLimit, TifFok);
    msg.stp_mode = StpDecrement;
    release_message(msg);
    expect_fok_end(1'b0, "FOK of 3,250,000,001 by order");
    wait_idle();
    check_book(1);
    release_message(mass_inst_msg(1, 0, 1'b1));
    wait_idle();
  endtask

  // --------------------------------------------------------------------------
  // Followers that read the previous op's sums
  // --------------------------------------------------------------------------

  // One message alone on the book, so every continuation is a speculative
  // follower issued 4 cycles after its predecessor
  task automatic test_core_slack_follow(int unsigned rounds);
    crl_book_msg_t msg;
    stall_percent        = 0;
    retire_delay_percent = 0;
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned total;
      total = 0;
      for (int unsigned index = 0; index < 6; index++) begin
        int unsigned quantity;
        quantity = 1 + (round + index) % 4;
        if (Cfg.EnIceberg && index % 3 == 1) begin
          release_message(new_order(0, 2 + 2 * (index % 3), SideSell, MidTick + index / 3,
                                    3 * quantity, OrdIceberg, TifDay, 1'b0, quantity));
          total += 3 * quantity;
        end else begin
          release_message(new_order(0, 2 + 2 * (index % 3), SideSell, MidTick + index / 3,
                                    quantity));
          total += quantity;
        end
      end
      wait_idle();

      msg          = new_order(0, 0, SideBuy, MidTick + 1, total + round % 2, OrdLimit, TifFok);
      msg.stp_mode = (round % 3 == 0) ? StpNone : crl_stp_e'(StpCancelResting + round % 4);
      release_message(msg);
      expect_fok_end(round % 2 == 0, $sformatf("FOK of round %0d", round));
      wait_idle();
      check_book(0);
      if (round % 2 == 1) begin
        release_message(new_order(0, 0, SideBuy, MidTick + 1, total, OrdLimit, TifIoc));
        wait_idle();
      end
      expect_empty(0, SideSell);
      sweep_clean(0);
    end
    $display("followers at c7 behind their own c11: %0d scan steps, %0d fills",
             core_scan_follows, core_fill_follows);
    if (core_scan_follows == 0 || core_fill_follows == 0) begin
      $error("no scan step or fill read the sums of the op 4 cycles ahead of it");
      errors++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Self-trade in the middle of a sweep
  // --------------------------------------------------------------------------

  // Asks of 30 (other firm), an own-group iceberg of 60 (display 20) ahead
  // of 50 (other firm), and 20 (other firm) on the next level. The aggressor
  // ends before, at and after the own order's whole quantity.
  task automatic test_core_stp_sweep();
    crl_book_msg_t msg;
    int unsigned   sizes[5] = '{50, 89, 90, 91, 140};
    for (int mode = StpCancelResting; mode <= StpDecrement; mode++) begin
      foreach (sizes[index]) begin
        release_message(new_order(1, 2, SideSell, MidTick, 30));
        if (Cfg.EnIceberg) begin
          release_message(new_order(1, 1, SideSell, MidTick + 1, 60, OrdIceberg, TifDay, 1'b0,
                                    20));
        end else begin
          release_message(new_order(1, 1, SideSell, MidTick + 1, 60));
        end
        release_message(new_order(1, 4, SideSell, MidTick + 1, 50));
        release_message(new_order(1, 6, SideSell, MidTick + 2, 20));
        wait_idle();
        msg          = new_order(1, 0, SideBuy, MidTick + 2, sizes[index]);
        msg.stp_mode = crl_stp_e'(mode);
        release_message(msg);
        wait_idle();
        check_book(1);
        expect_dyn(1, 1'b0);
        release_message(mass_inst_msg(1, 0, 1'b1));
        wait_idle();
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Price band edges
  // --------------------------------------------------------------------------

  // The band instrument rests orders in pre-open, where no band applies, so
  // that some lie outside the band, and then moves the reference price to
  // the bottom, the middle and the top of the ladder.
  task automatic core_band_limit(int unsigned inst, bit side, int tick);
    if (tick >= 0 && tick < int'(Cfg.NumTicks)) begin
      release_message(new_order(inst, 6, side, tick, 1, OrdLimit, TifIoc));
    end
  endtask

  task automatic test_core_band();
    int unsigned refs[3];
    int          band;
    int unsigned inst;
    inst    = builder.band_instrument;
    band    = int'(builder.band_width);
    refs[0] = 2;
    refs[1] = MidTick;
    refs[2] = Cfg.NumTicks - 3;

    foreach (refs[index]) begin
      release_message(state_msg(inst, StatePreOpen));
      for (int offset = -band - 2; offset <= band + 2; offset += 2) begin
        int tick;
        tick = int'(refs[index]) + offset;
        if (tick < 0 || tick >= int'(Cfg.NumTicks)) continue;
        if (offset > 0) begin
          release_message(new_order(inst, 2, SideSell, tick, 3));
        end else if (offset < 0) begin
          release_message(new_order(inst, 4, SideBuy, tick, 3));
        end
      end
      release_message(state_msg(inst, StateContinuous));
      wait_idle();

      // Market orders before the first reference price are not banded
      if (index == 0) begin
        release_message(new_order(inst, 0, SideBuy, 0, 1, OrdMarket, TifIoc));
        release_message(new_order(inst, 0, SideSell, 0, 1, OrdMarket, TifIoc));
        wait_idle();
      end

      release_message(ref_msg(inst, refs[index]));
      wait_idle();

      // Limits just inside and just outside each edge
      core_band_limit(inst, SideBuy, int'(refs[index]) + band + 1);
      core_band_limit(inst, SideBuy, int'(refs[index]) + band);
      core_band_limit(inst, SideSell, int'(refs[index]) - band - 1);
      core_band_limit(inst, SideSell, int'(refs[index]) - band);
      wait_idle();

      // Market orders stop at the band edge
      release_message(new_order(inst, 0, SideBuy, 0, 100, OrdMarket, TifIoc));
      release_message(new_order(inst, 0, SideSell, 0, 100, OrdMarket, TifIoc));
      wait_idle();
      check_book(inst);
      release_message(mass_inst_msg(inst, 0, 1'b1));
      wait_idle();
    end
  endtask

  // --------------------------------------------------------------------------
  // Named ops on a level above 2^32
  // --------------------------------------------------------------------------

  // Both level totals sit above 2^32, and each reduce, cancel and walk cancel
  // below takes one of them across a multiple of 2^32, through the sums that
  // a named op forms at c6 and c7. A fill and an instrument sweep then take
  // the rest through the c8 arithmetic on the read row.
  task automatic expect_reduce(int unsigned quantity, string what);
    expect_first(ResReduce, RsnNone, what);
    if (last_expected.size() != 0 && last_expected[0].quantity != quantity) begin
      $error("%s: model reduces by %0h", what, last_expected[0].quantity);
      errors++;
    end
  endtask

  task automatic test_core_named_wide();
    int unsigned ids [6];
    int unsigned tick;
    tick = MidTick + 2;

    // Three orders mostly visible and three mostly hidden, sessions 1 and 2
    for (int unsigned index = 0; index < 6; index++) begin
      int unsigned peak;
      peak = (index < 3) ? 32'h6000_0000 : 32'h1000_0000;
      release_message(new_order(0, 1 + index % 2, SideSell, tick, 32'h7000_0000, OrdIceberg,
                                TifDay, 1'b0, peak));
      ids[index] = last_id;
    end
    wait_idle();
    check_book(0);

    // Reduce within the visible quantity, then into the reserve
    release_message(named(BkModify, 0, 1, ids[0], tick, 32'h0800_0000));
    expect_reduce(32'h6800_0000, "reduce within the visible quantity");
    wait_idle();
    check_book(0);
    release_message(named(BkModify, 0, 2, ids[3], tick, 32'h1100_0000));
    expect_reduce(32'h5F00_0000, "reduce into the reserve");
    wait_idle();
    check_book(0);

    // Cancel and session walk
    release_message(named(BkCancel, 0, 1, ids[2]));
    expect_first(ResCancel, RsnRequested, "cancel on a wide level");
    wait_idle();
    check_book(0);
    release_message(mass_msg(2));
    wait_idle();
    check_book(0);

    // Fill through a refill, then sweep the rest
    release_message(new_order(0, 3, SideBuy, tick, 32'h6800_0000, OrdLimit, TifIoc));
    wait_idle();
    check_book(0);
    release_message(mass_inst_msg(0, 0, 1'b1));
    wait_idle();
    expect_empty(0, SideSell);
  endtask
