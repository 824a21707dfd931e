// ============================================================================
// tb_crl_book_session.svh
// Session list updates at retire and the session walk
// ============================================================================

  // --------------------------------------------------------------------------
  // Pool list view
  // --------------------------------------------------------------------------

  localparam int unsigned ListSlotBits = slot_w(Cfg);
  localparam int unsigned ListInstBits = inst_w(Cfg);
  localparam int unsigned ListSession = 2;
  localparam int unsigned ListOtherSession = 3;
  localparam int unsigned ListEdgeSession = 4;
  localparam int unsigned ListLoneSession = 5;

  typedef struct packed {
    logic                    valid;
    logic [ListSlotBits-1:0] slot;
    logic [ListInstBits-1:0] instrument;
  } list_next_t;

  typedef struct packed {
    logic                    first;
    logic [ListSlotBits-1:0] slot;
  } list_prev_t;

  typedef struct packed {
    logic [ListSlotBits-1:0] head;
    logic [ListInstBits-1:0] head_instrument;
    logic [ListSlotBits-1:0] tail;
    logic [ListSlotBits:0]   count;
  } list_row_t;

  // Every session list and linked flag of the pool against the model's lists
  task automatic check_session_lists(string where);
    bit listed[int unsigned];
    for (int unsigned session = 0; session < Cfg.NumSessions; session++) begin
      int unsigned queue[$];
      list_row_t   row;
      if (model.sessions.exists(session)) queue = model.sessions[session];
      row = list_row_t'(u_order_pool.u_session.u_head_ram.gen_array.memory_q[session]);
      if (32'(row.count) != queue.size()) begin
        $error("%s: session %0d list holds %0d orders, the model %0d", where, session,
               row.count, queue.size());
        errors++;
        continue;
      end
      if (queue.size() == 0) continue;
      if (32'(row.head) != queue[0] || 32'(row.tail) != queue[$] ||
          32'(row.head_instrument) != model.orders[queue[0]].inst) begin
        $error("%s: session %0d head %0h tail %0h, the model %0h and %0h", where, session,
               row.head, row.tail, queue[0], queue[$]);
        errors++;
      end
      foreach (queue[index]) begin
        list_next_t next;
        list_prev_t prev;
        logic       linked;
        listed[queue[index]] = 1'b1;
        next = list_next_t'(u_order_pool.u_session.u_next_ram.gen_array.memory_q[queue[index]]);
        prev = list_prev_t'(u_order_pool.u_session.u_prev_ram.gen_array.memory_q[queue[index]]);
        linked = u_order_pool.u_session.u_linked_ram.gen_array.memory_q[queue[index]];
        if (!linked || prev.first != (index == 0) ||
            (index != 0 && 32'(prev.slot) != queue[index-1])) begin
          $error("%s: session %0d slot %0h linked %0d prev %0h first %0d, the model %0h", where,
                 session, queue[index], linked, prev.slot, prev.first,
                 (index != 0) ? queue[index-1] : 0);
          errors++;
        end
        if (next.valid != (index + 1 < queue.size()) ||
            (next.valid && (32'(next.slot) != queue[index+1] ||
                            32'(next.instrument) != model.orders[queue[index+1]].inst))) begin
          $error("%s: session %0d slot %0h next %0h valid %0d, the model %0h", where, session,
                 queue[index], next.slot, next.valid,
                 (index + 1 < queue.size()) ? queue[index+1] : 0);
          errors++;
        end
      end
    end
    for (int unsigned slot = 0; slot < model.high_water; slot++) begin
      if (!listed.exists(slot) && u_order_pool.u_session.u_linked_ram.gen_array.memory_q[slot]) begin
        $error("%s: slot %0h is linked, but on no list of the model", where, slot);
        errors++;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Bypass counters
  // --------------------------------------------------------------------------

  int unsigned list_hits = 0;
  int unsigned next_hits = 0;
  int unsigned prev_hits = 0;
  int unsigned linked_hits = 0;
  int unsigned contra_passes = 0;
  int unsigned paired_passes = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      list_hits     += 32'(u_order_pool.u_session.list_hit_q);
      next_hits     += 32'(u_order_pool.u_session.next_hit_q);
      prev_hits     += 32'(u_order_pool.u_session.prev_hit_q);
      linked_hits   += 32'(u_order_pool.u_session.linked_hit_q);
      contra_passes += 32'(u_order_pool.u_session.p0_q.valid && u_order_pool.u_session.p0_q.contra);
      paired_passes += 32'(u_order_pool.u_session.p0_q.valid && u_order_pool.u_session.p1_q.valid);
    end
  end

  task automatic expect_more(string what, int unsigned earlier, int unsigned later);
    if (later <= earlier) begin
      $error("%s: never seen", what);
      errors++;
    end
  endtask

  function automatic string show_hits();
    return $sformatf("list %0d next %0d prev %0d linked %0d, contra passes %0d, pairs %0d",
                     list_hits, next_hits, prev_hits, linked_hits, contra_passes, paired_passes);
  endfunction

  // --------------------------------------------------------------------------
  // Held retire
  // --------------------------------------------------------------------------

  // The retire path is held until the message has written every record, so
  // its beats reach the pool one per cycle.
  function automatic bit all_finished();
    foreach (window[index]) begin
      if (!window[index].finished && !window[index].front_done) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic let_go();
    while (!all_finished()) step();
    retire_hold = 1'b0;
    wait_idle();
  endtask

  task automatic release_held(crl_book_msg_t msg);
    retire_hold = 1'b1;
    release_message(msg);
    let_go();
  endtask

  task automatic session_setup();
    builder.stp_random   = 1'b0;
    stall_percent        = 0;
    retire_delay_percent = 0;
  endtask

  // --------------------------------------------------------------------------
  // Neighbours freed by consecutive fills
  // --------------------------------------------------------------------------

  // P, X1, X2 and N of one session; one buy fills X1 and X2, whose beats
  // reach the pool in consecutive cycles. X1 is the list head every other
  // round.
  task automatic test_session_fill_neighbours(int unsigned rounds);
    session_setup();
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned first_quantity;
      int unsigned prev_before;
      int unsigned list_before;
      int unsigned pairs_before;
      bit          at_head;
      at_head        = round % 2;
      first_quantity = 1 + round % 4;
      if (!at_head) release_message(new_order(0, ListSession, SideBuy, MidTick - 4, 3));
      release_message(new_order(0, ListSession, SideSell, MidTick + 1, first_quantity));
      release_message(new_order(0, ListSession, SideSell, MidTick + 1, 3));
      release_message(new_order(1, ListSession, SideBuy, MidTick - 5, 3));
      wait_idle();

      prev_before  = prev_hits;
      list_before  = list_hits;
      pairs_before = paired_passes;
      release_held(new_order(0, 0, SideBuy, MidTick + 1, first_quantity + 3));
      check_session_lists("fill neighbours");
      expect_more("fill neighbours: pass pair", pairs_before, paired_passes);
      expect_more("fill neighbours: prev bypass", prev_before, prev_hits);
      expect_more("fill neighbours: list bypass", list_before, list_hits);

      release_message(mass_msg(ListSession));
      wait_idle();
      check_session_lists("fill neighbours, after the walk");
      sweep_clean(0);
      sweep_clean(1);
    end
    $display("session bypass hits: %s", show_hits());
  endtask

  // --------------------------------------------------------------------------
  // Walk behind an unlink
  // --------------------------------------------------------------------------

  // The message just ahead of a session mass cancel frees the walker's next
  // entry: the head, a middle entry or the tail, with and without orders of
  // another instrument between, and once by a crossing modify whose beat
  // carries two list passes.
  task automatic test_session_walk_unlinked();
    session_setup();
    for (int unsigned variant = 0; variant < 8; variant++) begin
      int unsigned ids[3];
      bit          filtered;
      int unsigned target;
      filtered = (variant >= 3 && variant < 6) || variant == 7;
      target   = variant % 3;
      for (int unsigned index = 0; index < 3; index++) begin
        release_message(new_order(0, 1, SideSell, MidTick + 1 + index, 2));
        ids[index] = last_id;
        if (filtered) release_message(new_order(1, 1, SideBuy, MidTick - 2 - index, 2));
      end
      if (variant < 6) begin
        wait_idle();
        release_message(named(BkCancel, 0, 1, ids[target]));
      end else begin
        int unsigned buy;
        release_message(new_order(0, ListOtherSession, SideBuy, MidTick - 3, 2));
        buy = last_id;
        wait_idle();
        release_message(named(BkModify, 0, ListOtherSession, buy, MidTick + 1, 2));
      end
      release_message(filtered ? mass_inst_msg(0, 1, 1'b0) : mass_msg(1));
      wait_idle();
      check_session_lists("walk behind an unlink");
      release_message(mass_msg(1));
      wait_idle();
      sweep_clean(0);
      sweep_clean(1);
    end
  endtask

  // --------------------------------------------------------------------------
  // Crossing modify with a linked aggressor
  // --------------------------------------------------------------------------

  // The fill beat of a crossing modify frees the resting order and the
  // modified order, which is still on its session list. The two orders are
  // in two sessions or one, and the modify fills one or two neighbours.
  task automatic test_session_modify_contra();
    session_setup();
    for (int unsigned variant = 0; variant < 4; variant++) begin
      int unsigned buy;
      int unsigned buy_session;
      int unsigned contra_before;
      bit          two_fills;
      buy_session = (variant % 2) ? ListSession : ListOtherSession;
      two_fills   = variant >= 2;
      release_message(new_order(0, ListSession, SideBuy, MidTick - 6, 1));
      release_message(new_order(0, buy_session, SideBuy, MidTick - 3, 4));
      buy = last_id;
      release_message(new_order(0, ListSession, SideSell, MidTick + 1, two_fills ? 1 : 4));
      if (two_fills) release_message(new_order(0, ListSession, SideSell, MidTick + 1, 3));
      release_message(new_order(1, buy_session, SideSell, MidTick + 4, 1));
      wait_idle();

      contra_before = contra_passes;
      release_held(named(BkModify, 0, buy_session, buy, MidTick + 1, 4));
      check_session_lists("crossing modify");
      expect_more("crossing modify: contra pass", contra_before, contra_passes);

      release_message(mass_msg(ListSession));
      release_message(mass_msg(ListOtherSession));
      wait_idle();
      check_session_lists("crossing modify, after the walks");
      sweep_clean(0);
      sweep_clean(1);
    end
    $display("session bypass hits: %s", show_hits());
  endtask

  // --------------------------------------------------------------------------
  // Head and tail in consecutive beats
  // --------------------------------------------------------------------------

  // A buy of one session fills the session's own head order and rests as
  // its tail; a sell then fills that tail and rests. A one-order list goes
  // empty and gets a new order in consecutive beats.
  task automatic test_session_head_tail();
    int unsigned list_before;
    session_setup();
    list_before = list_hits;
    for (int unsigned round = 0; round < 2; round++) begin
      release_message(new_order(0, ListEdgeSession, SideSell, MidTick + 1, 2));
      release_message(new_order(1, ListEdgeSession, SideBuy, MidTick - 4, 3));
      release_message(new_order(1, ListEdgeSession, SideBuy, MidTick - 5, 3));
      release_message(new_order(1, ListLoneSession, SideSell, MidTick + 2, 2));
      wait_idle();

      release_held(new_order(0, ListEdgeSession, SideBuy, MidTick + 1, 5));
      check_session_lists("head out, tail in");
      release_held(new_order(0, ListEdgeSession, SideSell, MidTick + 1, 5));
      check_session_lists("tail out, tail in");
      release_held(new_order(1, ListLoneSession, SideBuy, MidTick + 2, 3));
      check_session_lists("lone order out, new order in");

      release_message(mass_msg(ListEdgeSession));
      release_message(mass_msg(ListLoneSession));
      wait_idle();
      check_session_lists("head and tail, after the walks");
      sweep_clean(0);
      sweep_clean(1);
    end
    expect_more("head and tail: list bypass", list_before, list_hits);
    $display("session bypass hits: %s", show_hits());
  endtask

  // --------------------------------------------------------------------------
  // Neighbour cancels in both orders
  // --------------------------------------------------------------------------

  // Orders of two sessions on random ticks of instrument 0, with orders of
  // instrument 1 between them on the session lists. The admin mass cancel
  // of instrument 0 removes them in tick order, which meets list neighbours
  // in both directions. Its records are held and then retire one per cycle.
  // A short session walk, held the same way, ends before its cancels retire.
  //
  // Y2 then Y1 make the next-link bypass only in a round where no random buy
  // rests at MidTick - 2 between them, and a random pair makes it now and
  // then. Every round reports whether it made the bypass, and the test fails
  // when no round did.
  task automatic test_session_cancel_pairs(int unsigned rounds);
    int unsigned prev_before;
    int unsigned made_rounds;
    session_setup();
    prev_before = prev_hits;
    made_rounds = 0;
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned next_before;
      bit          made;

      // Y1 (MidTick - 1) and Y2 (MidTick - 2) meet against list order
      release_message(new_order(0, ListSession, SideBuy, MidTick - 1, 1));
      release_message(new_order(0, ListSession, SideBuy, MidTick - 2, 1));
      release_message(new_order(1, ListSession, SideBuy, MidTick - 4, 1));
      release_message(new_order(0, ListOtherSession, SideBuy, MidTick - 3, 1));
      release_message(new_order(0, ListOtherSession, SideBuy, MidTick - 3, 2));
      release_message(new_order(1, ListOtherSession, SideBuy, MidTick - 4, 1));
      for (int unsigned number = 0; number < 10; number++) begin
        int unsigned session;
        bit          side;
        session = (number % 3 == 2) ? ListOtherSession : ListSession;
        side    = $urandom_range(1);
        release_message(new_order(0, session, side,
                                  side ? MidTick + 1 + $urandom_range(2) :
                                         MidTick - 1 - $urandom_range(1),
                                  1 + $urandom_range(3)));
        if ($urandom_range(3) == 0) begin
          release_message(new_order(1, session, SideBuy, MidTick - 3, 1));
        end
      end
      wait_idle();

      // Admin mass cancel
      next_before = next_hits;
      retire_hold = 1'b1;
      release_message(mass_inst_msg(0, 0, 1'b1));
      repeat (60) step();
      retire_hold = 1'b0;
      wait_idle();
      check_session_lists("instrument mass cancel");
      made = next_hits > next_before;
      made_rounds += 32'(made);
      if (made) $display("neighbour cancels, round %0d: next-link bypass made", round);
      else $display("neighbour cancels, round %0d: next-link bypass not made", round);

      // Short session walk
      for (int unsigned number = 0; number < 3; number++) begin
        release_message(new_order(0, ListSession, SideBuy, MidTick - 2, 1));
      end
      wait_idle();
      retire_hold = 1'b1;
      release_message(mass_inst_msg(0, ListSession, 1'b0));
      repeat (60) step();
      retire_hold = 1'b0;
      wait_idle();
      check_session_lists("short session walk");

      // Clean up
      release_message(mass_msg(ListSession));
      release_message(mass_msg(ListOtherSession));
      wait_idle();
      check_session_lists("neighbour cancels, after the walks");
      sweep_clean(0);
      sweep_clean(1);
    end

    $display("neighbour cancels: next-link bypass made in %0d of %0d rounds", made_rounds,
             rounds);
    if (made_rounds == 0) begin
      $error("neighbour cancels: no round made the next-link bypass");
      errors++;
    end
    expect_more("neighbour cancels: prev bypass", prev_before, prev_hits);
    $display("session bypass hits: %s", show_hits());
  endtask

  // --------------------------------------------------------------------------
  // Walk with a backlog at retire
  // --------------------------------------------------------------------------

  // A long session walk whose records are held, so its cancels reach the
  // pool one per cycle while the walker is still reading the list
  task automatic test_session_walk_backlog(int unsigned count);
    session_setup();
    for (int unsigned number = 0; number < count; number++) begin
      bit side;
      side = number % 2;
      release_message(new_order(number % 2, ListSession, side,
                                side ? MidTick + 1 + number % 5 : MidTick - 1 - number % 5, 1));
      if (number % 4 == 0) release_message(new_order(0, ListOtherSession, SideBuy, MidTick - 2, 1));
    end
    wait_idle();
    for (int unsigned spell = 0; spell < 4; spell++) begin
      retire_hold = 1'b1;
      if (spell == 0) release_message(mass_inst_msg(0, ListSession, 1'b0));
      if (spell == 2) release_message(mass_msg(ListSession));
      repeat (80) step();
      retire_hold = 1'b0;
      repeat (40) step();
    end
    wait_idle();
    check_session_lists("walk with a backlog");
    release_message(mass_msg(ListOtherSession));
    wait_idle();
    check_session_lists("walk with a backlog, after the walks");
    sweep_clean(0);
    sweep_clean(1);
  endtask

  // --------------------------------------------------------------------------
  // Place and cancel of one order in consecutive passes
  // --------------------------------------------------------------------------

  // A fill that ends a new aggressor, then the place and the cancel of X,
  // all held. The fill's probe holds the place's pass back until the
  // cancel's beat is queued behind it, so the two passes on X are a pair.
  task automatic test_session_place_cancel(int unsigned rounds);
    int unsigned linked_before;
    session_setup();
    linked_before = linked_hits;
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned id;
      release_message(new_order(1, ListOtherSession, SideSell, MidTick + 2, 2));
      if (round % 2) release_message(new_order(0, ListSession, SideBuy, MidTick - 4, 1));
      wait_idle();

      retire_hold = 1'b1;
      release_message(new_order(1, 0, SideBuy, MidTick + 2, 2));
      release_message(new_order(0, ListSession, SideBuy, MidTick - 3, 1));
      id = last_id;
      release_message(named(BkCancel, 0, ListSession, id));
      let_go();
      check_session_lists("place and cancel");

      release_message(mass_msg(ListSession));
      wait_idle();
      check_session_lists("place and cancel, after the walk");
      sweep_clean(0);
      sweep_clean(1);
    end
    expect_more("place and cancel: linked bypass", linked_before, linked_hits);
    $display("session bypass hits: %s", show_hits());
  endtask

  // --------------------------------------------------------------------------
  // Next-link bypass from consecutive fills
  // --------------------------------------------------------------------------

  // X1 and then X2 rest on one session's list with X2 at the better ask, so
  // one buy fills X2 and then X1. The two fill beats reach the pool in
  // consecutive cycles and their passes run against list order: the pass of
  // X1 reads the next link of X1 that the pass of X2 is about to write.
  // Rounds vary the quantities and put an order ahead of X1 or behind X2.
  task automatic test_session_next_bypass(int unsigned rounds);
    session_setup();
    for (int unsigned round = 0; round < rounds; round++) begin
      bit          with_head;
      bit          with_tail;
      int unsigned first_quantity;
      int unsigned second_quantity;
      int unsigned next_before;
      with_head       = round % 2;
      with_tail       = (round / 2) % 2;
      first_quantity  = 1 + round % 3;
      second_quantity = 1 + (round / 4) % 3;
      if (with_head) release_message(new_order(1, ListSession, SideBuy, MidTick - 4, 2));
      release_message(new_order(0, ListSession, SideSell, MidTick + 2, first_quantity));
      release_message(new_order(0, ListSession, SideSell, MidTick + 1, second_quantity));
      if (with_tail) release_message(new_order(1, ListSession, SideSell, MidTick + 3, 2));
      wait_idle();

      next_before = next_hits;
      release_held(new_order(0, 0, SideBuy, MidTick + 2, first_quantity + second_quantity));
      check_session_lists("next bypass");
      expect_more($sformatf("next bypass, round %0d: next link from the pass ahead", round),
                  next_before, next_hits);

      release_message(mass_msg(ListSession));
      wait_idle();
      check_session_lists("next bypass, after the walk");
      sweep_clean(0);
      sweep_clean(1);
    end
    $display("session bypass hits: %s", show_hits());
  endtask
