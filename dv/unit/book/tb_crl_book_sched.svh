// ============================================================================
// tb_crl_book_sched.svh
// Slot choice cases around the pick cycle
// ============================================================================

  // --------------------------------------------------------------------------
  // Case counters
  // --------------------------------------------------------------------------

  // The scheduler compares its pick with a reference pick in every slot, so
  // these counters only show that the traffic reached each case.
  int unsigned sched_head_moved = 0;
  int unsigned sched_moved_keeps = 0;
  int unsigned sched_offer_ending = 0;
  int unsigned sched_stall_holds = 0;
  int unsigned sched_offer_moved = 0;

  always @(posedge clk) begin
    if (rst_n && u_match.u_sched.slot_i) begin
      if (u_match.u_sched.moved && |u_match.u_sched.head_next_q) sched_head_moved++;
      if (u_match.u_sched.moved && |(u_match.u_sched.ending_q[0] & ~u_match.u_sched.ending_q[1]))
        sched_moved_keeps++;
      if (issue_ready && u_match.u_sched.ctx_q[u_match.u_sched.pick_index].valid)
        sched_offer_ending++;
      if (result_stall && |(u_match.u_sched.known_base_q & u_match.u_sched.is_head))
        sched_stall_holds++;
      if (issue_valid && u_match.u_sched.offer_head && u_match.u_sched.moved) sched_offer_moved++;
    end
  end

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------

  // Sweeps and single fills on eight instruments with a stalled and delayed
  // retire path, so that the head moves in the cycle before a pick, heads
  // wait on the stall, and non-head messages park after two ops
  task automatic test_sched_cases(int unsigned count);
    open_instruments(NumTestInstruments, NumRateInstruments);
    random_traffic(count, NumRateInstruments);
    wait_idle();
    check_books(NumRateInstruments);
    $display("sched cases: head moved %0d, moved head kept %0d, offer into ending %0d",
             sched_head_moved, sched_moved_keeps, sched_offer_ending);
    $display("sched cases: stall held head %0d, head offer as head moved %0d", sched_stall_holds,
             sched_offer_moved);
    if (sched_head_moved == 0 || sched_moved_keeps == 0 || sched_offer_ending == 0 ||
        sched_stall_holds == 0 || sched_offer_moved == 0) begin
      $error("sched cases: a slot choice case was not reached");
      errors++;
    end
  endtask
