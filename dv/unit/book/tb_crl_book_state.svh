  // ==========================================================================
  // tb_crl_book_state.svh
  // Books kept uncrossed outside call
  // ==========================================================================

  task automatic expect_uncrossed(int unsigned inst, string what);
    int unsigned bid;
    int unsigned ask;
    if (model.best(inst, SideBuy, bid) && model.best(inst, SideSell, ask) && bid >= ask) begin
      $error("%s: book of instrument %0d crossed, bid %0d ask %0d", what, inst, bid, ask);
      errors++;
    end
  endtask

  // Pre-open refuses a price that would cross, and every change out of call
  // runs the uncross first
  task automatic test_state_cross();
    order_s resting;
    int unsigned pick;

    release_message(state_msg(0, StatePreOpen));
    release_message(new_order(0, 1, SideSell, MidTick + 2, 10));
    release_message(new_order(0, 2, SideBuy, MidTick + 2, 4));
    expect_first(ResReject, RsnStateForbids, "crossing buy in pre-open");
    release_message(new_order(0, 2, SideBuy, MidTick + 1, 4));
    pick = 0;
    while (model.pick_live(0, pick, resting) && resting.side != SideBuy) pick++;
    release_message(named(BkModify, 0, resting.session, resting.id, MidTick + 3, 4));
    expect_first(ResReject, RsnStateForbids, "crossing modify in pre-open");
    release_message(named(BkModify, 0, resting.session, resting.id, MidTick, 6));
    wait_idle();
    expect_uncrossed(0, "pre-open");

    if (Cfg.EnAuction) begin
      release_message(state_msg(0, StateCall));
      release_message(new_order(0, 3, SideBuy, MidTick + 3, 6));
      release_message(new_order(0, 4, SideSell, MidTick - 1, 3));
      release_message(state_msg(0, StateHalted));
      wait_idle();
      expect_uncrossed(0, "halt from call");

      release_message(state_msg(0, StateCall));
      release_message(new_order(0, 3, SideBuy, MidTick + 4, 2));
      release_message(state_msg(0, StatePreOpen));
      wait_idle();
      expect_uncrossed(0, "pre-open from call");

      release_message(state_msg(0, StateCall));
      release_message(new_order(0, 4, SideSell, MidTick - 2, 5));
      release_message(state_msg(0, StateClosed));
      wait_idle();
      expect_uncrossed(0, "close from call");
    end

    release_message(state_msg(0, StateContinuous));
    wait_idle();
    check_book(0);
  endtask
