// ============================================================================
// tb_top_exec.svh
// Edge cases of the execute stage arithmetic
// ============================================================================

// A wide instrument takes lots of 65,535 units and up to 65,535 lots, so
// the largest order is 0xFFFE0001. One lot more or less then changes the
// low 16 bits whole, and 32,769 lots cross bit 31.
localparam int unsigned ExecWideLot    = 65_535;
localparam int unsigned ExecWideMax    = 65_535;
localparam int          ExecWideInst   = 6;

// A lot of 32,768 makes level totals of exactly 2^32
localparam int unsigned ExecBinaryLot  = 32_768;
localparam int          ExecBinaryInst = 5;

function automatic bit exec_test(string name);
  return name inside {"top_exec_fill_edges", "top_exec_iceberg_refill", "top_exec_stp_decrement",
                      "top_exec_stp_sweep", "top_exec_prescan", "top_exec_uncross_volume",
                      "top_exec_sweep_slots", "top_exec_level_carry", "top_exec_level_writes",
                      "top_exec_random_edges", "top_exec_prescan_wide_level"};
endfunction

// ----------------------------------------------------------------------------
// Orders and checks
// ----------------------------------------------------------------------------

function automatic int unsigned exec_lots(int unsigned count);
  return count * ExecWideLot;
endfunction

// Prices of 10 upward in steps of 1, so that the largest order stays
// inside the sessions' notional limit
task automatic exec_widen(crl_tb_env env, int instrument, int unsigned lot = ExecWideLot);
  env.inst_table[instrument].base_price = 10;
  env.inst_table[instrument].tick_size  = 1;
  env.inst_table[instrument].lot_size   = lot;
  env.inst_table[instrument].max_lots   = ExecWideMax;
  env.inst_table[instrument].band_ticks = 0;
  env.admin(make_inst_define(instrument, env.inst_table[instrument]));
  env.admin(make_state(instrument, StateContinuous));
  env.drain();
endtask

function automatic crl_frame_t exec_order(crl_tb_env env, int instrument, bit side, int tick,
                                          int unsigned quantity, crl_tif_e tif = TifDay,
                                          crl_stp_e stp = StpNone);
  return make_new_order(0, 0, instrument, side, OrdLimit, tif, env.price_at(instrument, tick),
                        quantity, 0, 0, stp);
endfunction

function automatic crl_frame_t exec_iceberg(crl_tb_env env, int instrument, bit side, int tick,
                                            int unsigned quantity, int unsigned peak);
  return make_new_order(0, 0, instrument, side, OrdIceberg, TifDay, env.price_at(instrument, tick),
                        quantity, peak);
endfunction

function automatic crl_frame_t exec_pre_scan(crl_tb_env env, int instrument, bit side, int tick,
                                             int unsigned quantity, int unsigned minimum,
                                             crl_stp_e stp);
  if (minimum == 0)
    return make_new_order(0, 0, instrument, side, OrdLimit, TifFok, env.price_at(instrument, tick),
                          quantity, 0, 0, stp);
  return make_new_order(0, 0, instrument, side, OrdMinQty, TifIoc, env.price_at(instrument, tick),
                        quantity, minimum, 0, stp);
endfunction

// Sends one message, waits for every output and returns its gseq
task automatic exec_send(crl_tb_env env, int session, crl_frame_t frame, output int gseq);
  int unsigned seq;
  seq = env.links[session].next_seq;
  env.submit(session, frame);
  env.drain();
  gseq = env.journal_gseq(session, seq, MsgNewOrder);
  if (gseq < 0) tb_error($sformatf("exec: message %0d of session %0d not journaled", seq, session));
endtask

// Each resting order drains alone, so time priority is as sent
task automatic exec_place(crl_tb_env env, int session, crl_frame_t frame, output longint id);
  int          gseq;
  tb_jrn_msg_t entry;
  exec_send(env, session, frame, gseq);
  id = -1;
  if (gseq >= 0 && env.journal_entry(gseq, entry))
    foreach (entry.results[i])
      if (entry.results[i].tag == (JrnResultTag | 8'(ResPlace)))
        id = longint'(entry.results[i].order_id);
  if (id < 0) tb_error($sformatf("exec setup: order of session %0d did not rest", session));
endtask

function automatic void exec_expect_gone(crl_tb_env env, string what, longint id);
  int slot;
  slot = int'(id & ((1 << scoreboard.model.slot_bits) - 1));
  if (id >= 0 && scoreboard.model.orders[slot].in_use && longint'(scoreboard.model.make_id(slot)) == id)
    tb_error($sformatf("%s: order %0h still rests in the model", what, id));
endfunction

function automatic void exec_expect_resting(crl_tb_env env, string what, int session,
                                            int instrument, int tick, longint visible);
  longint id;
  id = env.find_resting(session, instrument, tick);
  if (id < 0) tb_error($sformatf("%s: no order of session %0d rests at tick %0d", what, session,
                                 tick));
  else env.expect_model_order(what, id, visible, 0);
endfunction

function automatic longint exec_fill_sum(crl_tb_env env, int gseq, output int rejects);
  tb_jrn_msg_t entry;
  longint      sum;
  sum     = 0;
  rejects = 0;
  if (!env.journal_entry(gseq, entry)) return -1;
  foreach (entry.results[i]) begin
    if (entry.results[i].tag == (JrnResultTag | 8'(ResFill))) sum += entry.results[i].quantity;
    if (entry.results[i].tag == (JrnResultTag | 8'(ResReject))) rejects++;
  end
  return sum;
endfunction

// A short pre-scan ends in a reject, and its last step holds the count
task automatic exec_expect_short(crl_tb_env env, string what, int gseq, crl_reason_e reason,
                                 longint available);
  tb_jrn_msg_t     entry;
  crl_jrn_result_t last_step;
  int              steps;
  env.expect_last_record(what, gseq, ResReject, reason);
  if (!env.journal_entry(gseq, entry)) return;
  steps = 0;
  foreach (entry.results[i])
    if (entry.results[i].tag == (JrnResultTag | 8'(ResStep))) begin
      steps++;
      last_step = entry.results[i];
    end
  if (steps == 0) tb_error($sformatf("%s: no pre-scan step journaled", what));
  else if (last_step.quantity != 32'(available))
    tb_error($sformatf("%s: last pre-scan step counts %0d, expected %0d", what,
                       last_step.quantity, 32'(available)));
endtask

task automatic exec_expect_whole(crl_tb_env env, string what, int gseq, longint quantity);
  longint filled;
  int     rejects;
  filled = exec_fill_sum(env, gseq, rejects);
  if (rejects != 0 || filled != quantity)
    tb_error($sformatf("%s: filled %0d with %0d rejects, expected %0d in full", what, filled,
                       rejects, quantity));
endtask

task automatic exec_clear(crl_tb_env env, int instrument);
  env.admin(make_admin_mass(instrument));
  env.drain();
  if (scoreboard.model.best_tick(instrument, SideBuy) >= 0 ||
      scoreboard.model.best_tick(instrument, SideSell) >= 0)
    tb_error($sformatf("exec: instrument %0d not empty after an admin mass cancel", instrument));
endtask

// ----------------------------------------------------------------------------
// Remaining quantity against the head's visible quantity
// ----------------------------------------------------------------------------

// The aggressor brings the head's visible quantity plus delta units. A lead
// order one tick nearer makes the head fill a continuation, and an order
// one tick further takes what the head leaves.
task automatic exec_fill_case(crl_tb_env env, string what, int instrument, bit side,
                              int unsigned unit, int unsigned lead, int unsigned total,
                              int unsigned peak, int delta, bit further);
  int          sign;
  int          head_tick;
  int          gseq;
  int unsigned visible;
  int unsigned hidden;
  int unsigned refill;
  int unsigned aggressor;
  longint      head;
  longint      lead_id;
  longint      further_id;
  string       name;
  sign      = (side == SideSell) ? 1 : -1;
  head_tick = (side == SideSell) ? 20 : 30;
  visible   = (peak != 0) ? peak : total;
  hidden    = total - visible;
  aggressor = lead + visible;
  if (delta > 0) aggressor += unit;
  if (delta < 0) aggressor -= unit;
  name = $sformatf("%s, %s", what, (delta < 0) ? "one short" : (delta == 0) ? "exact" : "one over");

  // Book
  lead_id    = -1;
  further_id = -1;
  if (lead != 0) exec_place(env, 8, exec_order(env, instrument, side, head_tick - sign, lead), lead_id);
  if (peak != 0) exec_place(env, 1, exec_iceberg(env, instrument, side, head_tick, total, peak), head);
  else exec_place(env, 1, exec_order(env, instrument, side, head_tick, total), head);
  if (further)
    exec_place(env, 9, exec_order(env, instrument, side, head_tick + sign, 5 * unit), further_id);

  // Aggressor
  exec_send(env, 0, exec_order(env, instrument, !side, further ? head_tick + sign : head_tick,
                               aggressor, further ? TifIoc : TifDay), gseq);

  // Book after it
  if (lead != 0) exec_expect_gone(env, {name, ", lead order"}, lead_id);
  if (delta < 0) begin
    env.expect_model_order(name, head, unit, hidden);
  end else if (hidden == 0) begin
    exec_expect_gone(env, name, head);
    if (delta > 0 && !further)
      exec_expect_resting(env, {name, ", aggressor"}, 0, instrument, head_tick, unit);
  end else begin
    refill = (peak < hidden) ? peak : hidden;
    if (delta == 0) env.expect_model_order(name, head, refill, hidden - refill);
    else env.expect_model_order(name, head, refill - unit, hidden - refill);
  end
  if (further)
    env.expect_model_order({name, ", further order"}, further_id,
                           (delta > 0 && hidden == 0) ? 4 * unit : 5 * unit, 0);
  exec_clear(env, instrument);
endtask

// A bid moved onto the head's tick re-enters with the head's quantity plus
// delta steps
task automatic exec_modify_case(crl_tb_env env, int instrument, int unsigned total,
                                int unsigned step, int delta);
  int unsigned quantity;
  longint      head;
  longint      moved;
  string       name;
  quantity = total;
  if (delta > 0) quantity += step;
  if (delta < 0) quantity -= step;
  name = $sformatf("modify of %0d onto a head of %0d", quantity, total);
  exec_place(env, 0, exec_order(env, instrument, SideBuy, 15, 10 * step), moved);
  exec_place(env, 1, exec_order(env, instrument, SideSell, 20, total), head);
  env.submit(0, make_modify(0, 0, instrument, 32'(moved), env.price_at(instrument, 20), quantity));
  env.drain();
  if (delta < 0) begin
    env.expect_model_order(name, head, step, 0);
    exec_expect_gone(env, name, moved);
  end else begin
    exec_expect_gone(env, name, head);
    if (delta == 0) exec_expect_gone(env, name, moved);
    else env.expect_model_order(name, moved, step, 0);
  end
  exec_clear(env, instrument);
endtask

task automatic exec_fill_edges(crl_tb_env env);
  exec_widen(env, ExecWideInst);
  for (int delta = -1; delta <= 1; delta++) begin
    exec_modify_case(env, 3, 12, 1, delta);
    exec_modify_case(env, ExecWideInst, exec_lots(65_534), ExecWideLot, delta);
  end
  for (int delta = -1; delta <= 1; delta++) begin
    for (int side = SideBuy; side <= SideSell; side++) begin
      string label;
      label = (side == SideSell) ? "sells" : "bids";

      // Units
      exec_fill_case(env, {"lone head, ", label}, 3, side, 1, 0, 40, 0, delta, 0);
      exec_fill_case(env, {"head after a fill, ", label}, 3, side, 1, 7, 40, 0, delta, 1);
      exec_fill_case(env, {"iceberg head, ", label}, 3, side, 1, 0, 100, 40, delta, 0);
      exec_fill_case(env, {"iceberg after a fill, ", label}, 3, side, 1, 7, 100, 40, delta, 1);

      // Wide lots around bit 31 and the top of the range
      exec_fill_case(env, {"wide head at 2^31, ", label}, ExecWideInst, side, ExecWideLot, 0,
                     exec_lots(32_768), 0, delta, 0);
      exec_fill_case(env, {"wide head after a fill, ", label}, ExecWideInst, side, ExecWideLot,
                     exec_lots(1), exec_lots(65_533), 0, delta, 1);
      exec_fill_case(env, {"wide iceberg head, ", label}, ExecWideInst, side, ExecWideLot, 0,
                     exec_lots(65_535), exec_lots(32_768), delta, 0);
      exec_fill_case(env, {"wide iceberg after a fill, ", label}, ExecWideInst, side, ExecWideLot,
                     exec_lots(1), exec_lots(65_533), exec_lots(32_768), delta, 1);
    end
  end
endtask

// ----------------------------------------------------------------------------
// Iceberg refills
// ----------------------------------------------------------------------------

// Iceberg alone at tick 20 against one IOC buy, with the fills worked by hand
task automatic exec_iceberg_sweep(crl_tb_env env, string what, int instrument, int unsigned total,
                                  int unsigned peak, int unsigned quantity,
                                  int unsigned fills[$], longint visible);
  int              gseq;
  int              price;
  longint          iceberg;
  crl_jrn_result_t expected[$];
  price = env.price_at(instrument, 20);
  exec_place(env, 1, exec_iceberg(env, instrument, SideSell, 20, total, peak), iceberg);
  exec_send(env, 0, exec_order(env, instrument, SideBuy, 20, quantity, TifIoc), gseq);
  foreach (fills[i]) begin
    bit refill;
    refill = (i + 1 < fills.size()) || (visible > 0 && fills[i] == peak && quantity < total);
    expected.push_back(env.record_of_kind(ResFill, iceberg, price, fills[i], SideSell, refill));
  end
  if (quantity > total)
    env.expect_records_but_last(what, gseq, expected);
  else env.expect_records(what, gseq, expected);
  if (visible < 0) exec_expect_gone(env, what, iceberg);
  else env.expect_model_order(what, iceberg, visible, 0);
  exec_clear(env, instrument);
endtask

task automatic exec_iceberg_refill(crl_tb_env env);
  localparam int Inst = 4;
  int              gseq;
  int              price;
  longint          iceberg;
  longint          plain;
  crl_jrn_result_t expected[$];
  exec_widen(env, ExecWideInst);
  price = env.price_at(Inst, 20);

  // Refill to the tail with reserve left, then with the last of it
  exec_place(env, 1, exec_iceberg(env, Inst, SideSell, 20, 30, 10), iceberg);
  exec_place(env, 7, exec_order(env, Inst, SideSell, 20, 5), plain);
  exec_send(env, 0, exec_order(env, Inst, SideBuy, 20, 10), gseq);
  env.expect_records("refill with reserve left", gseq,
                     '{env.record_of_kind(ResFill, iceberg, price, 10, SideSell, 1)});
  env.expect_model_order("refill with reserve left", iceberg, 10, 10);
  exec_send(env, 0, exec_order(env, Inst, SideBuy, 20, 5), gseq);
  env.expect_records("order ahead of the refilled iceberg", gseq,
                     '{env.record_of_kind(ResFill, plain, price, 5, SideSell)});
  exec_send(env, 0, exec_order(env, Inst, SideBuy, 20, 10), gseq);
  env.expect_records("refill of the last reserve", gseq,
                     '{env.record_of_kind(ResFill, iceberg, price, 10, SideSell, 1)});
  env.expect_model_order("refill of the last reserve", iceberg, 10, 0);
  exec_send(env, 0, exec_order(env, Inst, SideBuy, 20, 10), gseq);
  env.expect_records("visible used up without reserve", gseq,
                     '{env.record_of_kind(ResFill, iceberg, price, 10, SideSell)});
  exec_expect_gone(env, "visible used up without reserve", iceberg);
  exec_clear(env, Inst);

  // One sweep through every refill of a lone iceberg
  exec_iceberg_sweep(env, "last refill below the peak", Inst, 25, 10, 25, '{10, 10, 5}, -1);
  exec_iceberg_sweep(env, "last refill below the peak, one short", Inst, 25, 10, 24,
                     '{10, 10, 4}, 1);
  exec_iceberg_sweep(env, "last refill below the peak, one over", Inst, 25, 10, 26, '{10, 10, 5},
                     -1);
  exec_iceberg_sweep(env, "reserve one over the peak", Inst, 21, 10, 21, '{10, 10, 1}, -1);
  exec_iceberg_sweep(env, "reserve one under the peak", Inst, 19, 10, 19, '{10, 9}, -1);
  exec_iceberg_sweep(env, "peak equal to the quantity", Inst, 10, 10, 10, '{10}, -1);
  exec_iceberg_sweep(env, "peak of one", Inst, 4, 1, 4, '{1, 1, 1, 1}, -1);

  // Bid iceberg moved behind a plain bid twice
  exec_place(env, 1, exec_iceberg(env, Inst, SideBuy, 30, 25, 10), iceberg);
  exec_place(env, 7, exec_order(env, Inst, SideBuy, 30, 3), plain);
  price = env.price_at(Inst, 30);
  exec_send(env, 0, exec_order(env, Inst, SideSell, 30, 28, TifIoc), gseq);
  expected = '{
      env.record_of_kind(ResFill, iceberg, price, 10, SideBuy, 1),
      env.record_of_kind(ResFill, plain, price, 3, SideBuy),
      env.record_of_kind(ResFill, iceberg, price, 10, SideBuy, 1),
      env.record_of_kind(ResFill, iceberg, price, 5, SideBuy)
  };
  env.expect_records("bid iceberg behind a plain bid", gseq, expected);
  exec_expect_gone(env, "bid iceberg behind a plain bid", iceberg);
  exec_clear(env, Inst);

  // Wide refills
  exec_place(env, 1, exec_iceberg(env, ExecWideInst, SideSell, 20, exec_lots(65_535),
                                  exec_lots(32_768)), iceberg);
  price = env.price_at(ExecWideInst, 20);
  exec_send(env, 0, exec_order(env, ExecWideInst, SideBuy, 20, exec_lots(32_768)), gseq);
  env.expect_records("wide refill below the peak", gseq,
                     '{env.record_of_kind(ResFill, iceberg, price, exec_lots(32_768), SideSell, 1)});
  env.expect_model_order("wide refill below the peak", iceberg, exec_lots(32_767), 0);
  exec_send(env, 0, exec_order(env, ExecWideInst, SideBuy, 20, exec_lots(32_767)), gseq);
  exec_expect_gone(env, "wide refill below the peak", iceberg);
  exec_clear(env, ExecWideInst);
  exec_iceberg_sweep(env, "wide thirds", ExecWideInst, exec_lots(65_535), exec_lots(21_845),
                     exec_lots(65_535), '{exec_lots(21_845), exec_lots(21_845), exec_lots(21_845)},
                     -1);
  exec_iceberg_sweep(env, "wide refill of one lot", ExecWideInst, exec_lots(65_535),
                     exec_lots(65_534), exec_lots(65_535), '{exec_lots(65_534), exec_lots(1)}, -1);
  exec_iceberg_sweep(env, "wide refill of one lot, one short", ExecWideInst, exec_lots(65_535),
                     exec_lots(65_534), exec_lots(65_534), '{exec_lots(65_534)}, exec_lots(1));
endtask

// ----------------------------------------------------------------------------
// Self-trade decrement
// ----------------------------------------------------------------------------

// An own-group order (session 3) of total, less what session 0 fills first,
// against a decrementing IOC of session 2 that brings quantity past an
// optional lead fill. Session 1's order of 5 units waits behind the own
// order and takes what the aggressor has left.
task automatic exec_decrement_case(crl_tb_env env, string what, int instrument, bit side,
                                   int unsigned unit, int unsigned lead, int unsigned total,
                                   int unsigned peak, int unsigned filled, int unsigned quantity,
                                   longint visible, longint hidden);
  int          sign;
  int          head_tick;
  int          gseq;
  int unsigned leaves;
  longint      own;
  longint      behind;
  longint      lead_id;
  sign      = (side == SideSell) ? 1 : -1;
  head_tick = (side == SideSell) ? 20 : 30;
  leaves    = total - filled;

  // Book
  if (peak != 0) exec_place(env, 3, exec_iceberg(env, instrument, side, head_tick, total, peak), own);
  else exec_place(env, 3, exec_order(env, instrument, side, head_tick, total), own);
  if (filled != 0) exec_send(env, 0, exec_order(env, instrument, !side, head_tick, filled, TifIoc), gseq);
  exec_place(env, 1, exec_order(env, instrument, side, head_tick, 5 * unit), behind);
  lead_id = -1;
  if (lead != 0) exec_place(env, 8, exec_order(env, instrument, side, head_tick - sign, lead), lead_id);

  // Aggressor
  exec_send(env, 2, exec_order(env, instrument, !side, head_tick, lead + quantity, TifIoc,
                               StpDecrement), gseq);
  if (quantity < leaves) env.expect_last_record(what, gseq, ResReduce, RsnSelfTrade, quantity);
  else if (quantity == leaves) env.expect_last_record(what, gseq, ResCancel, RsnSelfTrade, quantity);
  if (visible < 0) exec_expect_gone(env, what, own);
  else env.expect_model_order(what, own, visible, hidden);
  env.expect_model_order({what, ", order behind"}, behind,
                         (quantity > leaves) ? 5 * unit - (quantity - leaves) : 5 * unit, 0);
  if (lead != 0) exec_expect_gone(env, {what, ", lead order"}, lead_id);
  exec_clear(env, instrument);
endtask

task automatic exec_stp_decrement(crl_tb_env env);
  localparam int Inst = 5;
  int              gseq;
  int              price;
  longint          first;
  longint          second;
  longint          behind;
  crl_jrn_result_t expected[$];
  exec_widen(env, ExecWideInst);

  // Iceberg of 10 shown and 20 hidden, and a plain order of 30
  for (int side = SideBuy; side <= SideSell; side++) begin
    exec_decrement_case(env, "decrement one short of the iceberg", Inst, side, 1, 0, 30, 10, 0, 29,
                        1, 0);
    exec_decrement_case(env, "decrement of the whole iceberg", Inst, side, 1, 0, 30, 10, 0, 30, -1,
                        0);
    exec_decrement_case(env, "decrement one over the iceberg", Inst, side, 1, 0, 30, 10, 0, 31, -1,
                        0);
  end
  exec_decrement_case(env, "decrement one short of the hidden part", Inst, SideSell, 1, 0, 30, 10,
                      0, 19, 10, 1);
  exec_decrement_case(env, "decrement of the hidden part", Inst, SideSell, 1, 0, 30, 10, 0, 20, 10,
                      0);
  exec_decrement_case(env, "decrement one over the hidden part", Inst, SideSell, 1, 0, 30, 10, 0,
                      21, 9, 0);
  exec_decrement_case(env, "decrement one short of a plain order", Inst, SideSell, 1, 0, 30, 0, 0,
                      29, 1, 0);
  exec_decrement_case(env, "decrement of a plain order", Inst, SideSell, 1, 0, 30, 0, 0, 30, -1, 0);
  exec_decrement_case(env, "decrement one over a plain order", Inst, SideSell, 1, 0, 30, 0, 0, 31,
                      -1, 0);

  // After a fill one tick nearer
  exec_decrement_case(env, "decrement after a fill, one short", Inst, SideSell, 1, 7, 30, 10, 0,
                      29, 1, 0);
  exec_decrement_case(env, "decrement after a fill, exact", Inst, SideSell, 1, 7, 30, 10, 0, 30,
                      -1, 0);
  exec_decrement_case(env, "decrement after a fill, one over", Inst, SideSell, 1, 7, 30, 10, 0, 31,
                      -1, 0);
  exec_decrement_case(env, "decrement after a fill, hidden part", Inst, SideBuy, 1, 7, 30, 10, 0,
                      20, 10, 0);

  // Against an iceberg that has traded, so leaves are below the original
  exec_decrement_case(env, "decrement of a traded iceberg, exact", Inst, SideSell, 1, 0, 30, 10, 4,
                      26, -1, 0);
  exec_decrement_case(env, "decrement of a traded iceberg, one short", Inst, SideSell, 1, 0, 30,
                      10, 4, 25, 1, 0);

  // Two own-group orders in a row, then session 1
  price = env.price_at(Inst, 20);
  for (int quantity = 24; quantity <= 26; quantity++) begin
    exec_place(env, 3, exec_order(env, Inst, SideSell, 20, 10), first);
    exec_place(env, 2, exec_order(env, Inst, SideSell, 20, 15), second);
    exec_place(env, 1, exec_order(env, Inst, SideSell, 20, 5), behind);
    exec_send(env, 2, exec_order(env, Inst, SideBuy, 20, quantity, TifIoc, StpDecrement), gseq);
    expected = '{env.record_of_kind(ResCancel, first, 0, 10)};
    if (quantity == 24) begin
      expected.push_back(env.record_of_kind(ResReduce, second, price, 14, SideSell));
      env.expect_records("decrement of two own orders, one short", gseq, expected);
      env.expect_model_order("decrement of two own orders, one short", second, 1, 0);
    end else begin
      expected.push_back(env.record_of_kind(ResCancel, second, 0, 15));
      if (quantity == 26) expected.push_back(env.record_of_kind(ResFill, behind, price, 1, SideSell));
      env.expect_records($sformatf("decrement of two own orders, %s",
                                   (quantity == 25) ? "exact" : "one over"), gseq, expected);
      exec_expect_gone(env, "decrement of two own orders", second);
    end
    exec_clear(env, Inst);
  end

  // Wide: 0x7FFF8000 shown and 0x7FFE8001 hidden
  exec_decrement_case(env, "wide decrement one short", ExecWideInst, SideSell, ExecWideLot, 0,
                      exec_lots(65_535), exec_lots(32_768), 0, exec_lots(65_534), exec_lots(1), 0);
  exec_decrement_case(env, "wide decrement exact", ExecWideInst, SideSell, ExecWideLot, 0,
                      exec_lots(65_535), exec_lots(32_768), 0, exec_lots(65_535), -1, 0);
  exec_decrement_case(env, "wide decrement one over", ExecWideInst, SideSell, ExecWideLot, 0,
                      exec_lots(65_535), exec_lots(32_768), exec_lots(1), exec_lots(65_535), -1, 0);
  exec_decrement_case(env, "wide decrement of the hidden part", ExecWideInst, SideBuy, ExecWideLot,
                      0, exec_lots(65_535), exec_lots(32_768), 0, exec_lots(32_767),
                      exec_lots(32_768), 0);
  exec_decrement_case(env, "wide decrement one short of the hidden part", ExecWideInst, SideSell,
                      ExecWideLot, 0, exec_lots(65_535), exec_lots(32_768), 0, exec_lots(32_766),
                      exec_lots(32_768), exec_lots(1));
  exec_decrement_case(env, "wide decrement one over the hidden part", ExecWideInst, SideSell,
                      ExecWideLot, 0, exec_lots(65_535), exec_lots(32_768), 0, exec_lots(32_768),
                      exec_lots(32_767), 0);
  exec_decrement_case(env, "wide decrement after a fill, one over", ExecWideInst, SideSell,
                      ExecWideLot, exec_lots(1), exec_lots(65_533), exec_lots(32_768), 0,
                      exec_lots(65_534), -1, 0);
endtask

// ----------------------------------------------------------------------------
// Self-trade in the middle of a sweep
// ----------------------------------------------------------------------------

// Asks of 10 at tick 19 (session 1), then at tick 20 an iceberg of 30
// showing 10 (session 7), an own-group order of 12 (session 3) and 5
// (session 8), and 20 at tick 21 (session 9). Bids mirror them from
// tick 31 down.
typedef struct {
  longint low;
  longint iceberg;
  longint own;
  longint plain;
  longint far;
} exec_stp_book_t;

task automatic exec_stp_book(crl_tb_env env, int instrument, bit side, output exec_stp_book_t book);
  int sign;
  int base;
  sign = (side == SideSell) ? 1 : -1;
  base = (side == SideSell) ? 20 : 30;
  exec_place(env, 1, exec_order(env, instrument, side, base - sign, 10), book.low);
  exec_place(env, 7, exec_iceberg(env, instrument, side, base, 30, 10), book.iceberg);
  exec_place(env, 3, exec_order(env, instrument, side, base, 12), book.own);
  exec_place(env, 8, exec_order(env, instrument, side, base, 5), book.plain);
  exec_place(env, 9, exec_order(env, instrument, side, base + sign, 20), book.far);
endtask

task automatic exec_stp_sweep(crl_tb_env env);
  localparam int Inst = 7;
  crl_stp_e        modes[4];
  int              gseq;
  int              sign;
  int              base;
  int              low_price;
  int              price;
  longint          low;
  longint          own;
  longint          plain;
  exec_stp_book_t  book;
  crl_jrn_result_t expected[$];
  exec_widen(env, ExecWideInst);
  modes = '{StpCancelResting, StpCancelAggressor, StpCancelBoth, StpDecrement};

  for (int side = SideBuy; side <= SideSell; side++) begin
    sign      = (side == SideSell) ? 1 : -1;
    base      = (side == SideSell) ? 20 : 30;
    low_price = env.price_at(Inst, base - sign);
    price     = env.price_at(Inst, base);
    foreach (modes[m]) begin
      string name;

      // Used up on the refill just ahead of the own order
      name = $sformatf("%s, %s, used up ahead of the own order", modes[m].name(),
                       (side == SideSell) ? "asks" : "bids");
      exec_stp_book(env, Inst, side, book);
      exec_send(env, 2, exec_order(env, Inst, !side, base + sign, 20, TifIoc, modes[m]), gseq);
      env.expect_records(name, gseq, '{
                         env.record_of_kind(ResFill, book.low, low_price, 10, side),
                         env.record_of_kind(ResFill, book.iceberg, price, 10, side, 1)
                         });
      env.expect_model_order(name, book.own, 12, 0);
      exec_clear(env, Inst);

      // One unit left at the own order
      name = $sformatf("%s, %s, one unit at the own order", modes[m].name(),
                       (side == SideSell) ? "asks" : "bids");
      exec_stp_book(env, Inst, side, book);
      exec_send(env, 2, exec_order(env, Inst, !side, base + sign, 21, TifIoc, modes[m]), gseq);
      expected = '{
          env.record_of_kind(ResFill, book.low, low_price, 10, side),
          env.record_of_kind(ResFill, book.iceberg, price, 10, side, 1)
      };
      case (modes[m])
        StpCancelResting: begin
          expected.push_back(env.record_of_kind(ResCancel, book.own, 0, 12));
          expected.push_back(env.record_of_kind(ResFill, book.plain, price, 1, side));
          env.expect_records(name, gseq, expected);
          env.expect_model_order(name, book.plain, 4, 0);
        end
        StpCancelAggressor: begin
          env.expect_records_but_last(name, gseq, expected);
          env.expect_last_record(name, gseq, ResCancel, RsnSelfTrade, 1);
          env.expect_model_order(name, book.own, 12, 0);
        end
        StpCancelBoth: begin
          expected.push_back(env.record_of_kind(ResCancel, book.own, 0, 12));
          env.expect_records_but_last(name, gseq, expected);
          env.expect_last_record(name, gseq, ResCancel, RsnSelfTrade, 1);
          exec_expect_gone(env, name, book.own);
        end
        default: begin
          expected.push_back(env.record_of_kind(ResReduce, book.own, price, 1, side));
          env.expect_records(name, gseq, expected);
          env.expect_model_order(name, book.own, 11, 0);
        end
      endcase
      env.expect_model_order({name, ", iceberg"}, book.iceberg, 10, 10);
      exec_clear(env, Inst);

      // Far past the own order
      name = $sformatf("%s, %s, through the sweep", modes[m].name(),
                       (side == SideSell) ? "asks" : "bids");
      exec_stp_book(env, Inst, side, book);
      exec_send(env, 2, exec_order(env, Inst, !side, base + sign, 70, TifIoc, modes[m]), gseq);
      exec_clear(env, Inst);
    end
  end

  // Own order at the head of the second level, met with nothing left or
  // with one unit left
  price = env.price_at(Inst, 20);
  for (int m = 1; m <= 2; m++) begin
    for (int extra = 0; extra <= 1; extra++) begin
      string name;
      name = $sformatf("%s, own order heads the next level, %0d over", modes[m].name(), extra);
      exec_place(env, 1, exec_order(env, Inst, SideSell, 19, 10), low);
      exec_place(env, 3, exec_order(env, Inst, SideSell, 20, 12), own);
      exec_place(env, 8, exec_order(env, Inst, SideSell, 20, 5), plain);
      exec_send(env, 2, exec_order(env, Inst, SideBuy, 20, 10 + extra, TifIoc, modes[m]), gseq);
      expected = '{env.record_of_kind(ResFill, low, env.price_at(Inst, 19), 10, SideSell)};
      if (extra == 0) begin
        env.expect_records(name, gseq, expected);
        env.expect_model_order(name, own, 12, 0);
      end else begin
        if (modes[m] == StpCancelBoth) expected.push_back(env.record_of_kind(ResCancel, own, 0, 12));
        env.expect_records_but_last(name, gseq, expected);
        env.expect_last_record(name, gseq, ResCancel, RsnSelfTrade, 1);
      end
      env.expect_model_order({name, ", plain order"}, plain, 5, 0);
      exec_clear(env, Inst);
    end
  end

  // Runs of own-group orders between plain ones, an own iceberg and a lone
  // own order on the next level
  for (int m = 0; m < 4; m += 3) begin
    for (int quantity = 30; quantity <= 60; quantity += 30) begin
      string  name;
      longint own_first;
      longint own_second;
      longint own_iceberg;
      longint own_lone;
      longint far;
      name = $sformatf("%s through a run of own orders, %0d", modes[m].name(), quantity);
      exec_place(env, 1, exec_order(env, Inst, SideSell, 20, 5), low);
      exec_place(env, 3, exec_order(env, Inst, SideSell, 20, 6), own_first);
      exec_place(env, 2, exec_order(env, Inst, SideSell, 20, 7), own_second);
      exec_place(env, 7, exec_order(env, Inst, SideSell, 20, 8), plain);
      exec_place(env, 3, exec_iceberg(env, Inst, SideSell, 20, 20, 4), own_iceberg);
      exec_place(env, 3, exec_order(env, Inst, SideSell, 21, 9), own_lone);
      exec_place(env, 8, exec_order(env, Inst, SideSell, 22, 10), far);
      exec_send(env, 2, exec_order(env, Inst, SideBuy, 22, quantity, TifIoc, modes[m]), gseq);
      exec_expect_gone(env, name, own_first);
      exec_expect_gone(env, name, own_second);
      if (modes[m] == StpDecrement && quantity == 30)
        env.expect_model_order(name, own_iceberg, 4, 12);
      else exec_expect_gone(env, name, own_iceberg);
      exec_clear(env, Inst);
    end
  end

  // Wide: 40,000 lots ahead of an own order of 30,000 lots
  price = env.price_at(ExecWideInst, 20);
  for (int m = 1; m <= 2; m++) begin
    for (int extra = 0; extra <= 1; extra++) begin
      string name;
      name = $sformatf("wide %s, %0d lot over", modes[m].name(), extra);
      exec_place(env, 1, exec_order(env, ExecWideInst, SideSell, 19, exec_lots(40_000)), low);
      exec_place(env, 3, exec_order(env, ExecWideInst, SideSell, 20, exec_lots(30_000)), own);
      exec_place(env, 8, exec_order(env, ExecWideInst, SideSell, 20, exec_lots(5)), plain);
      exec_send(env, 2, exec_order(env, ExecWideInst, SideBuy, 20, exec_lots(40_000 + extra),
                                   TifIoc, modes[m]), gseq);
      expected = '{
          env.record_of_kind(ResFill, low, env.price_at(ExecWideInst, 19), exec_lots(40_000),
                             SideSell)
      };
      if (extra == 0) begin
        env.expect_records(name, gseq, expected);
        env.expect_model_order(name, own, exec_lots(30_000), 0);
      end else begin
        if (modes[m] == StpCancelBoth)
          expected.push_back(env.record_of_kind(ResCancel, own, 0, exec_lots(30_000)));
        env.expect_records_but_last(name, gseq, expected);
        env.expect_last_record(name, gseq, ResCancel, RsnSelfTrade, exec_lots(1));
      end
      exec_clear(env, ExecWideInst);
    end
  end
endtask

// ----------------------------------------------------------------------------
// Pre-scan of FOK and minimum quantity
// ----------------------------------------------------------------------------

// Asks of 30 at tick 20, an iceberg of 50 showing 10 and 15 behind it at
// 21, and 20 at 22. An own-group order of 25 (session 3) sits behind the
// iceberg (place 1), at the head of tick 22 (place 2) or behind the 20 at
// tick 22 (place 3), or nowhere (place 0). Bids mirror them from tick 22
// down to 20.
task automatic exec_pre_scan_book(crl_tb_env env, int instrument, bit side, int place);
  int     near;
  int     sign;
  longint id;
  sign = (side == SideSell) ? 1 : -1;
  near = (side == SideSell) ? 20 : 22;
  exec_place(env, 1, exec_order(env, instrument, side, near, 30), id);
  exec_place(env, 7, exec_iceberg(env, instrument, side, near + sign, 50, 10), id);
  if (place == 1) exec_place(env, 3, exec_order(env, instrument, side, near + sign, 25), id);
  exec_place(env, 8, exec_order(env, instrument, side, near + sign, 15), id);
  if (place == 2) exec_place(env, 3, exec_order(env, instrument, side, near + 2 * sign, 25), id);
  exec_place(env, 9, exec_order(env, instrument, side, near + 2 * sign, 20), id);
  if (place == 3) exec_place(env, 3, exec_order(env, instrument, side, near + 2 * sign, 25), id);
endtask

// What the count reaches by the rules of the specification
function automatic int exec_available(crl_stp_e mode, int place);
  if (place == 0) return 115;
  if (mode == StpNone) return 140;
  if (mode == StpCancelResting) return 115;
  case (place)
    1:       return 40;
    2:       return 95;
    default: return 115;
  endcase
endfunction

// One needed quantity over the count, then exactly the count. A minimum of
// zero makes it an FOK of the needed quantity, otherwise an IOC of 150.
task automatic exec_pre_scan_pair(crl_tb_env env, string what, int instrument, bit side,
                                  int place, int session, crl_stp_e mode, bit minimum);
  int          gseq;
  int          far;
  int unsigned available;
  far       = (side == SideSell) ? 22 : 20;
  available = exec_available(mode, place);
  exec_pre_scan_book(env, instrument, side, place);
  exec_send(env, session, exec_pre_scan(env, instrument, !side, far, minimum ? 150 : available + 1,
                                        minimum ? available + 1 : 0, mode), gseq);
  exec_expect_short(env, {what, ", one over"}, gseq, minimum ? RsnMinQtyUnmet : RsnFokUnfilled,
                    available);
  exec_send(env, session, exec_pre_scan(env, instrument, !side, far, minimum ? 150 : available,
                                        minimum ? available : 0, mode), gseq);
  if (!minimum) begin
    exec_expect_whole(env, {what, ", exact"}, gseq, available);
  end else begin
    int     rejects;
    longint filled;
    filled = exec_fill_sum(env, gseq, rejects);
    if (rejects != 0 || filled < available)
      tb_error($sformatf("%s, exact: filled %0d with %0d rejects, minimum %0d", what, filled,
                         rejects, available));
  end
  exec_clear(env, instrument);
endtask

task automatic exec_prescan(crl_tb_env env);
  localparam int Inst = 5;
  crl_stp_e modes[5];
  int       gseq;
  longint   id;
  exec_widen(env, ExecWideInst);
  modes = '{StpNone, StpCancelResting, StpCancelAggressor, StpCancelBoth, StpDecrement};

  // FOK and minimum quantity without and with an own-group order in the way
  for (int minimum = 0; minimum <= 1; minimum++) begin
    string kind;
    kind = minimum ? "minimum" : "FOK";
    exec_pre_scan_pair(env, {kind, " without a group"}, Inst, SideSell, 0, 0, StpNone, minimum);
    for (int place = 0; place <= 3; place++)
      foreach (modes[m])
        exec_pre_scan_pair(env, $sformatf("%s, %s, own order at place %0d", kind, modes[m].name(),
                                          place), Inst, SideSell, place, 2, modes[m], minimum);
  end

  // Sell FOK against the bids
  for (int place = 1; place <= 3; place += 2)
    for (int m = 1; m <= 2; m++)
      exec_pre_scan_pair(env, $sformatf("sell FOK, %s, own order at place %0d", modes[m].name(),
                                        place), Inst, SideBuy, place, 2, modes[m], 0);

  // Wide count that skips an own order of 0xFFFE0001, which would take it
  // past 2^32
  for (int short_lots = 0; short_lots <= 1; short_lots++) begin
    string name;
    name = short_lots ? "wide FOK past an own order, one lot over" : "wide FOK past an own order";
    exec_place(env, 1, exec_order(env, ExecWideInst, SideSell, 20, exec_lots(20_000)), id);
    exec_place(env, 3, exec_order(env, ExecWideInst, SideSell, 21, exec_lots(65_535)), id);
    exec_place(env, 7, exec_iceberg(env, ExecWideInst, SideSell, 21, exec_lots(30_000),
                                    exec_lots(7_000)), id);
    exec_place(env, 8, exec_order(env, ExecWideInst, SideSell, 22, exec_lots(15_535 - short_lots)),
               id);
    exec_send(env, 2, exec_pre_scan(env, ExecWideInst, SideBuy, 22, exec_lots(65_535), 0,
                                    StpCancelResting), gseq);
    if (short_lots) exec_expect_short(env, name, gseq, RsnFokUnfilled, exec_lots(65_534));
    else exec_expect_whole(env, name, gseq, exec_lots(65_535));
    exec_clear(env, ExecWideInst);
  end

  // Wide book of 0xFFFE0001 over three levels with iceberg reserve, and one
  // lot short of it
  for (int short_lots = 0; short_lots <= 1; short_lots++) begin
    string name;
    name = short_lots ? "wide FOK one lot over" : "wide FOK exact";
    exec_place(env, 1, exec_order(env, ExecWideInst, SideSell, 20, exec_lots(20_000)), id);
    exec_place(env, 7, exec_iceberg(env, ExecWideInst, SideSell, 21, exec_lots(30_000),
                                    exec_lots(7_000)), id);
    exec_place(env, 8, exec_order(env, ExecWideInst, SideSell, 22, exec_lots(15_535 - short_lots)),
               id);
    exec_send(env, 0, exec_pre_scan(env, ExecWideInst, SideBuy, 22, exec_lots(65_535), 0, StpNone),
              gseq);
    if (short_lots) begin
      exec_expect_short(env, name, gseq, RsnFokUnfilled, exec_lots(65_534));
      exec_send(env, 0, exec_pre_scan(env, ExecWideInst, SideBuy, 22, exec_lots(65_535),
                                      exec_lots(65_534), StpNone), gseq);
      exec_expect_whole(env, "wide minimum exact", gseq, exec_lots(65_534));
    end else begin
      exec_expect_whole(env, name, gseq, exec_lots(65_535));
    end
    exec_clear(env, ExecWideInst);
  end

  // Two levels whose sum passes 2^32 on the level that reaches the need
  exec_place(env, 1, exec_order(env, ExecWideInst, SideSell, 20, exec_lots(40_000)), id);
  exec_place(env, 7, exec_order(env, ExecWideInst, SideSell, 21, exec_lots(40_000)), id);
  exec_send(env, 0, exec_pre_scan(env, ExecWideInst, SideBuy, 21, exec_lots(65_535), 0, StpNone),
            gseq);
  exec_expect_whole(env, "wide FOK with a sum past 2^32", gseq, exec_lots(65_535));
  exec_clear(env, ExecWideInst);

  // Counted by order, with an own-group order at tick 22 and a hidden
  // reserve in the level before it
  for (int short_lots = 0; short_lots <= 1; short_lots++) begin
    string name;
    name = short_lots ? "wide FOK by order, one lot over" : "wide FOK by order, past 2^32";
    exec_place(env, 1, exec_order(env, ExecWideInst, SideSell, 20,
                                  short_lots ? exec_lots(30_000) : exec_lots(40_000)), id);
    exec_place(env, 7, exec_iceberg(env, ExecWideInst, SideSell, 21,
                                    short_lots ? exec_lots(35_534) : exec_lots(40_000),
                                    exec_lots(10_000)), id);
    exec_place(env, 3, exec_order(env, ExecWideInst, SideSell, 22, exec_lots(1)), id);
    exec_send(env, 2, exec_pre_scan(env, ExecWideInst, SideBuy, 22, exec_lots(65_535), 0,
                                    StpCancelAggressor), gseq);
    if (short_lots) exec_expect_short(env, name, gseq, RsnFokUnfilled, exec_lots(65_534));
    else exec_expect_whole(env, name, gseq, exec_lots(65_535));
    exec_clear(env, ExecWideInst);
  end
endtask

// ----------------------------------------------------------------------------
// Uncross volume
// ----------------------------------------------------------------------------

task automatic exec_call(crl_tb_env env, int instrument);
  env.admin(make_state(instrument, StateCall));
  env.admin(make_ref_price(instrument, env.price_at(instrument, 21)));
  env.drain();
endtask

// Leaves call and checks the uncross against the worked tick and volume
task automatic exec_uncross(crl_tb_env env, string what, int instrument, longint volume,
                            crl_jrn_result_t fills[$]);
  int              tick;
  int              price;
  longint          model_volume;
  crl_jrn_result_t expected[$];
  env.model_uncross(instrument, tick, price, model_volume);
  if (tick != 21 || model_volume != volume)
    tb_error($sformatf("%s: the model uncrosses at tick %0d for %0d, worked tick 21 for %0d", what,
                       tick, model_volume, volume));
  env.admin(make_state(instrument, StateContinuous));
  env.drain();
  expected.push_back(env.record_of_kind(ResUncross, 0, env.price_at(instrument, 21), volume));
  foreach (fills[i]) expected.push_back(fills[i]);
  expected.push_back(env.record_of_kind(ResState));
  env.expect_records(what, env.last_state_change(instrument, StateContinuous), expected);
endtask

// Orders of one side at one tick, each placed alone
task automatic exec_queue(crl_tb_env env, int instrument, bit side, int tick,
                          int unsigned quantities[$], output longint ids[$]);
  int sessions[3] = '{1, 7, 8};
  ids.delete();
  foreach (quantities[i]) begin
    longint id;
    exec_place(env, sessions[i], exec_order(env, instrument, side, tick, quantities[i]), id);
    ids.push_back(id);
  end
endtask

// Three orders at the near tick of one side against the other side, with
// the volume ending on the second order or extra units into the third.
// The other side is split into orders of the largest quantity allowed.
task automatic exec_uncross_queue(crl_tb_env env, string what, int instrument, bit side,
                                  int unsigned sizes[$], int unsigned extra);
  int              tick;
  int              price;
  longint          volume;
  longint          left;
  longint          largest;
  longint          ids[$];
  crl_jrn_result_t fills[$];
  crl_jrn_result_t contra_fills[$];
  tick    = (side == SideBuy) ? 22 : 20;
  price   = env.price_at(instrument, 21);
  volume  = longint'(sizes[0]) + longint'(sizes[1]) + longint'(extra);
  largest = longint'(env.lot(instrument)) * longint'(env.inst_table[instrument].max_lots);
  exec_call(env, instrument);
  exec_queue(env, instrument, side, tick, sizes, ids);
  fills = '{
      env.record_of_kind(ResAuctionFill, ids[0], price, sizes[0], side),
      env.record_of_kind(ResAuctionFill, ids[1], price, sizes[1], side)
  };
  if (extra != 0) fills.push_back(env.record_of_kind(ResAuctionFill, ids[2], price, extra, side));
  left = volume;
  while (left > 0) begin
    longint id;
    longint part;
    part = (left > largest) ? largest : left;
    exec_place(env, 0, exec_order(env, instrument, !side, 42 - tick, 32'(part)), id);
    contra_fills.push_back(env.record_of_kind(ResAuctionFill, id, price, part, !side));
    left -= part;
  end

  // Buy fills are journaled first, whichever side runs out
  if (side == SideBuy) foreach (contra_fills[i]) fills.push_back(contra_fills[i]);
  else begin
    foreach (fills[i]) contra_fills.push_back(fills[i]);
    fills = contra_fills;
  end
  exec_uncross(env, what, instrument, volume, fills);
  exec_expect_gone(env, {what, ", second order"}, ids[1]);
  env.expect_model_order({what, ", third order"}, ids[2], sizes[2] - extra, 0);
  exec_clear(env, instrument);
endtask

task automatic exec_uncross_volume(crl_tb_env env);
  localparam int Inst = 7;
  int              price;
  longint          iceberg;
  longint          plain;
  longint          contra;
  crl_jrn_result_t fills[$];
  exec_widen(env, ExecWideInst);
  price = env.price_at(Inst, 21);

  // Plain orders, each side running out
  for (int side = SideBuy; side <= SideSell; side++)
    for (int extra = 0; extra <= 1; extra++)
      exec_uncross_queue(env, $sformatf("uncross %s, %0d into the third",
                                        (side == SideBuy) ? "bids" : "asks", extra), Inst, side,
                         '{10, 15, 20}, extra);

  // Iceberg at the head of the bids, with a plain bid behind it
  for (int volume = 10; volume <= 16; volume++) begin
    string name;
    if (!(volume inside {10, 11, 15, 16})) continue;
    name = $sformatf("uncross of %0d against a bid iceberg", volume);
    exec_call(env, Inst);
    exec_place(env, 1, exec_iceberg(env, Inst, SideBuy, 22, 30, 10), iceberg);
    exec_place(env, 7, exec_order(env, Inst, SideBuy, 22, 5), plain);
    exec_place(env, 0, exec_order(env, Inst, SideSell, 20, volume), contra);
    fills = '{env.record_of_kind(ResAuctionFill, iceberg, price, 10, SideBuy, 1)};
    if (volume > 10)
      fills.push_back(env.record_of_kind(ResAuctionFill, plain, price, (volume > 15) ? 5 : volume - 10,
                                         SideBuy));
    if (volume > 15)
      fills.push_back(env.record_of_kind(ResAuctionFill, iceberg, price, volume - 15, SideBuy));
    fills.push_back(env.record_of_kind(ResAuctionFill, contra, price, volume, SideSell));
    exec_uncross(env, name, Inst, volume, fills);
    env.expect_model_order(name, iceberg, (volume > 15) ? 10 - (volume - 15) : 10, 10);
    exec_clear(env, Inst);
  end

  // Wide: volume of twice 0xFFFE0001, and one lot more
  for (int extra = 0; extra <= 1; extra++)
    exec_uncross_queue(env, $sformatf("wide uncross, %0d lot into the third", extra),
                       ExecWideInst, SideBuy,
                       '{exec_lots(65_535), exec_lots(65_535), exec_lots(65_535)},
                       extra ? ExecWideLot : 0);

  // Volume of 0xFFFFFFFF and of 2^32 + 0xFFFE
  for (int lots = 2; lots <= 3; lots++) begin
    string           name;
    longint          first;
    longint          second;
    longint          low;
    longint          high;
    longint          volume;
    int              wide_price;
    name       = $sformatf("wide uncross of %0d lots", 65_535 + lots);
    wide_price = env.price_at(ExecWideInst, 21);
    volume     = longint'(65_535 + lots) * ExecWideLot;
    exec_call(env, ExecWideInst);
    exec_place(env, 1, exec_order(env, ExecWideInst, SideBuy, 22, exec_lots(65_535)), first);
    exec_place(env, 7, exec_order(env, ExecWideInst, SideBuy, 22, exec_lots(65_535)), second);
    exec_place(env, 0, exec_order(env, ExecWideInst, SideSell, 20, exec_lots(65_535)), low);
    exec_place(env, 8, exec_order(env, ExecWideInst, SideSell, 20, exec_lots(lots)), high);
    fills = '{
        env.record_of_kind(ResAuctionFill, first, wide_price, exec_lots(65_535), SideBuy),
        env.record_of_kind(ResAuctionFill, second, wide_price, exec_lots(lots), SideBuy),
        env.record_of_kind(ResAuctionFill, low, wide_price, exec_lots(65_535), SideSell),
        env.record_of_kind(ResAuctionFill, high, wide_price, exec_lots(lots), SideSell)
    };
    exec_uncross(env, name, ExecWideInst, volume, fills);
    env.expect_model_order(name, second, exec_lots(65_535 - lots), 0);
    exec_clear(env, ExecWideInst);
  end
endtask

// ----------------------------------------------------------------------------
// Sweeps in consecutive op slots
// ----------------------------------------------------------------------------

// Sends an aggressor alone and checks that its fills left the feed at the
// sweep rate, one op slot apart
task automatic exec_sweep(crl_tb_env env, string what, int session, crl_frame_t frame,
                          int expected_fills, output int gseq);
  int          events_before;
  int          fills;
  real         interval;
  tb_jrn_msg_t entry;
  events_before = feed_event_cycle.size();
  exec_send(env, session, frame, gseq);
  if (!env.journal_entry(gseq, entry)) return;
  fills = env.count_records(entry, ResFill);
  if (fills != expected_fills) begin
    tb_error($sformatf("%s: %0d fills, expected %0d", what, fills, expected_fills));
    return;
  end
  if (feed_event_cycle.size() < events_before + fills) begin
    tb_error($sformatf("%s: fills missing on the feed", what));
    return;
  end
  interval = real'(feed_event_cycle[events_before+fills-1] - feed_event_cycle[events_before]) / real'(fills - 1);
  $display("exec sweep: %s, %0d fills, %0.2f cycles per fill", what, fills, interval);
  if (interval > FillTarget + RateTolerance)
    tb_error($sformatf("%s: %0.2f cycles per fill, target %0.2f", what, interval, FillTarget));
endtask

// Levels of three orders, one order, a lone iceberg refilling in place, an
// iceberg with an order behind it, an empty tick and two single orders
task automatic exec_sweep_book(crl_tb_env env, int instrument, bit side);
  int     sign;
  int     base;
  longint id;
  sign = (side == SideSell) ? 1 : -1;
  base = (side == SideSell) ? 10 : 40;
  exec_place(env, 1, exec_order(env, instrument, side, base, 5), id);
  exec_place(env, 7, exec_order(env, instrument, side, base, 6), id);
  exec_place(env, 9, exec_order(env, instrument, side, base, 7), id);
  exec_place(env, 1, exec_order(env, instrument, side, base + sign, 4), id);
  exec_place(env, 7, exec_iceberg(env, instrument, side, base + 2 * sign, 30, 5), id);
  exec_place(env, 9, exec_iceberg(env, instrument, side, base + 3 * sign, 12, 5), id);
  exec_place(env, 1, exec_order(env, instrument, side, base + 3 * sign, 3), id);
  exec_place(env, 7, exec_order(env, instrument, side, base + 5 * sign, 8), id);
  exec_place(env, 9, exec_order(env, instrument, side, base + 6 * sign, 9), id);
endtask

task automatic exec_sweep_slots(crl_tb_env env);
  localparam int Inst = 3;
  int     gseq;
  int     first;
  int     sign;
  int     base;
  longint id;
  longint last;
  exec_widen(env, ExecWideInst);

  for (int side = SideBuy; side <= SideSell; side++) begin
    string label;
    label = (side == SideSell) ? "asks" : "bids";
    sign  = (side == SideSell) ? 1 : -1;
    base  = (side == SideSell) ? 10 : 40;

    // Sweep of 80 of 84 across six levels
    exec_sweep_book(env, Inst, side);
    exec_sweep(env, {"mixed levels, ", label}, 0,
               exec_order(env, Inst, !side, base + 6 * sign, 80, TifIoc), 16, gseq);
    last = env.find_resting(9, Inst, base + 6 * sign);
    env.expect_model_order({"mixed levels, ", label}, last, 4, 0);

    // Used up at the end of a level with another level beyond, and the next
    // message on the instrument right behind it
    exec_place(env, 1, exec_order(env, Inst, side, base + 7 * sign, 10), id);
    exec_place(env, 7, exec_order(env, Inst, side, base + 8 * sign, 10), id);
    first = int'(env.links[0].next_seq);
    env.submit(0, exec_order(env, Inst, !side, base + 8 * sign, 14, TifIoc));
    env.submit(0, exec_order(env, Inst, !side, base + 8 * sign, 10, TifIoc));
    env.drain();
    env.expect_last_record({"ended on a level end, ", label},
                           env.journal_gseq(0, first, MsgNewOrder), ResFill, RsnNone, 10);
    env.expect_last_record({"next message behind it, ", label},
                           env.journal_gseq(0, first + 1, MsgNewOrder), ResFill, RsnNone, 10);
    exec_clear(env, Inst);
  end

  // Wide sweeps: 0xFFFE0001 over three levels with a lone iceberg, and a
  // remaining quantity of 0x7FFF8000 against a head of exactly that
  exec_place(env, 1, exec_order(env, ExecWideInst, SideSell, 10, exec_lots(20_000)), id);
  exec_place(env, 7, exec_iceberg(env, ExecWideInst, SideSell, 11, exec_lots(30_000),
                                  exec_lots(10_000)), id);
  exec_place(env, 9, exec_order(env, ExecWideInst, SideSell, 12, exec_lots(15_535)), id);
  exec_sweep(env, "wide levels", 0,
             exec_order(env, ExecWideInst, SideBuy, 12, exec_lots(65_535), TifIoc), 5, gseq);
  exec_place(env, 1, exec_order(env, ExecWideInst, SideBuy, 30, exec_lots(32_767)), id);
  exec_place(env, 7, exec_order(env, ExecWideInst, SideBuy, 29, exec_lots(32_768)), id);
  exec_place(env, 9, exec_order(env, ExecWideInst, SideBuy, 28, exec_lots(1)), id);
  exec_sweep(env, "wide remaining at 2^31", 0,
             exec_order(env, ExecWideInst, SideSell, 28, exec_lots(65_535), TifIoc), 2, gseq);
  env.expect_model_order("wide remaining at 2^31", id, exec_lots(1), 0);
  exec_clear(env, ExecWideInst);
endtask

// ----------------------------------------------------------------------------
// Level totals across 2^32
// ----------------------------------------------------------------------------

// Two orders of 65,535 binary lots and one of 2 lots make a level of 2^32,
// whose low word is zero
task automatic exec_binary_level(crl_tb_env env, bit side, int tick, int sessions[3],
                                 output longint ids[3]);
  int unsigned sizes[3];
  sizes = '{65_535 * ExecBinaryLot, 65_535 * ExecBinaryLot, 2 * ExecBinaryLot};
  foreach (sizes[i])
    exec_place(env, sessions[i], exec_order(env, ExecBinaryInst, side, tick, sizes[i]), ids[i]);
endtask

task automatic exec_level_carry(crl_tb_env env);
  int unsigned     largest;
  int              gseq;
  int              price;
  longint          id;
  longint          buys[3];
  longint          sells[3];
  crl_jrn_result_t fills[$];
  exec_widen(env, ExecWideInst);
  exec_widen(env, ExecBinaryInst, ExecBinaryLot);
  largest = 65_535 * ExecBinaryLot;

  // FOK of the largest quantity against a level of 2^32, of 2^32 less one
  // lot, and behind one lot on the level before
  for (int round = 0; round < 3; round++) begin
    string name;
    name = $sformatf("FOK against a level of 2^32, round %0d", round);
    if (round == 2)
      exec_place(env, 9, exec_order(env, ExecBinaryInst, SideSell, 20, ExecBinaryLot), id);
    exec_binary_level(env, SideSell, 21, '{1, 7, 8}, sells);
    if (round == 1)
      exec_send(env, 0, exec_order(env, ExecBinaryInst, SideBuy, 21, ExecBinaryLot, TifIoc), gseq);
    exec_send(env, 0, exec_pre_scan(env, ExecBinaryInst, SideBuy, 21, largest, 0, StpNone), gseq);
    exec_expect_whole(env, name, gseq, largest);
    exec_clear(env, ExecBinaryInst);
  end

  // Uncross of 2^32, and of 2^32 less one lot after a bid is reduced in
  // place below the 2^32 level
  price = env.price_at(ExecBinaryInst, 21);
  for (int reduce = 0; reduce <= 1; reduce++) begin
    string  name;
    longint volume;
    name   = reduce ? "uncross after a reduction below 2^32" : "uncross of 2^32";
    volume = 64'h1_0000_0000 - (reduce ? ExecBinaryLot : 0);
    exec_call(env, ExecBinaryInst);
    exec_binary_level(env, SideBuy, 22, '{1, 7, 8}, buys);
    exec_binary_level(env, SideSell, 20, '{0, 9, 10}, sells);
    if (reduce) begin
      env.submit(8, make_modify(0, 0, ExecBinaryInst, 32'(buys[2]), env.price_at(ExecBinaryInst, 22),
                                ExecBinaryLot));
      env.drain();
      env.expect_model_order(name, buys[2], ExecBinaryLot, 0);
    end
    fills = '{
        env.record_of_kind(ResAuctionFill, buys[0], price, largest, SideBuy),
        env.record_of_kind(ResAuctionFill, buys[1], price, largest, SideBuy),
        env.record_of_kind(ResAuctionFill, buys[2], price, (2 - reduce) * ExecBinaryLot, SideBuy),
        env.record_of_kind(ResAuctionFill, sells[0], price, largest, SideSell),
        env.record_of_kind(ResAuctionFill, sells[1], price, largest, SideSell),
        env.record_of_kind(ResAuctionFill, sells[2], price, (2 - reduce) * ExecBinaryLot, SideSell)
    };
    exec_uncross(env, name, ExecBinaryInst, volume, fills);
    if (reduce) env.expect_model_order(name, sells[2], ExecBinaryLot, 0);
    exec_clear(env, ExecBinaryInst);
  end

  // Wide level of 0x1_0000_FFFE taken to 0xFFFFFFFF by a fill, then met by
  // an FOK of the largest quantity
  exec_place(env, 1, exec_order(env, ExecWideInst, SideSell, 21, exec_lots(65_535)), id);
  exec_place(env, 7, exec_order(env, ExecWideInst, SideSell, 21, exec_lots(3)), id);
  exec_send(env, 0, exec_order(env, ExecWideInst, SideBuy, 21, exec_lots(1), TifIoc), gseq);
  exec_send(env, 0, exec_pre_scan(env, ExecWideInst, SideBuy, 21, exec_lots(65_535), 0, StpNone),
            gseq);
  exec_expect_whole(env, "FOK against a wide level of 0xFFFFFFFF", gseq, exec_lots(65_535));
  env.expect_model_order("FOK against a wide level of 0xFFFFFFFF", id, exec_lots(2), 0);
  exec_clear(env, ExecWideInst);
endtask

// ----------------------------------------------------------------------------
// Level totals written by fills, refills, self-trade and uncross
// ----------------------------------------------------------------------------

// Reads the totals back through the pre-scan by level: an FOK of session 12
// one lot over what rests up to the tick, whose last step must count it,
// then an FOK of exactly that
task automatic exec_probe(crl_tb_env env, string what, int instrument, bit side, int tick,
                          longint available);
  int          gseq;
  int unsigned lot;
  lot = env.lot(instrument);
  exec_send(env, 12, exec_pre_scan(env, instrument, !side, tick, 32'(available) + lot, 0, StpNone),
            gseq);
  exec_expect_short(env, {what, ", probe one over"}, gseq, RsnFokUnfilled, available);
  exec_send(env, 12, exec_pre_scan(env, instrument, !side, tick, 32'(available), 0, StpNone), gseq);
  exec_expect_whole(env, {what, ", probe"}, gseq, available);
  exec_clear(env, instrument);
endtask

task automatic exec_level_writes(crl_tb_env env);
  localparam int Inst = 4;
  crl_stp_e modes[3];
  int       gseq;
  longint   id;
  exec_widen(env, ExecWideInst);
  modes = '{StpCancelResting, StpCancelBoth, StpCancelAggressor};

  // Partial fill, and a fill that refills an iceberg
  exec_place(env, 1, exec_order(env, Inst, SideSell, 20, 30), id);
  exec_place(env, 7, exec_order(env, Inst, SideSell, 21, 10), id);
  exec_send(env, 0, exec_order(env, Inst, SideBuy, 20, 7, TifIoc), gseq);
  exec_probe(env, "after a partial fill", Inst, SideSell, 21, 33);
  exec_place(env, 1, exec_iceberg(env, Inst, SideSell, 20, 30, 10), id);
  exec_place(env, 7, exec_order(env, Inst, SideSell, 20, 5), id);
  exec_place(env, 8, exec_order(env, Inst, SideSell, 21, 10), id);
  exec_send(env, 0, exec_order(env, Inst, SideBuy, 20, 10, TifIoc), gseq);
  exec_probe(env, "after a refill", Inst, SideSell, 21, 35);

  // Decrement into the hidden part, and of the whole iceberg
  for (int quantity = 15; quantity <= 30; quantity += 15) begin
    string name;
    name = $sformatf("after a decrement of %0d", quantity);
    exec_place(env, 3, exec_iceberg(env, Inst, SideSell, 20, 30, 10), id);
    exec_place(env, 1, exec_order(env, Inst, SideSell, 20, 5), id);
    exec_place(env, 7, exec_order(env, Inst, SideSell, 21, 10), id);
    exec_send(env, 2, exec_order(env, Inst, SideBuy, 20, quantity, TifIoc, StpDecrement), gseq);
    exec_probe(env, name, Inst, SideSell, 21, 45 - quantity);
  end

  // Own iceberg met in the middle of a sweep
  foreach (modes[m]) begin
    string name;
    name = $sformatf("after %s in a sweep", modes[m].name());
    exec_place(env, 1, exec_order(env, Inst, SideSell, 20, 5), id);
    exec_place(env, 3, exec_iceberg(env, Inst, SideSell, 20, 30, 10), id);
    exec_place(env, 7, exec_order(env, Inst, SideSell, 20, 6), id);
    exec_place(env, 8, exec_order(env, Inst, SideSell, 21, 10), id);
    exec_send(env, 2, exec_order(env, Inst, SideBuy, 21, 8, TifIoc, modes[m]), gseq);
    case (modes[m])
      StpCancelResting: exec_probe(env, name, Inst, SideSell, 21, 13);
      StpCancelBoth:    exec_probe(env, name, Inst, SideSell, 21, 16);
      default:          exec_probe(env, name, Inst, SideSell, 21, 46);
    endcase
  end

  // What an uncross leaves: an iceberg of 30 showing 10 keeps 25 after 5
  exec_call(env, Inst);
  exec_place(env, 1, exec_order(env, Inst, SideSell, 20, 10), id);
  exec_place(env, 7, exec_iceberg(env, Inst, SideSell, 20, 30, 10), id);
  exec_place(env, 0, exec_order(env, Inst, SideBuy, 22, 15), id);
  env.admin(make_state(Inst, StateContinuous));
  env.drain();
  exec_probe(env, "after an uncross", Inst, SideSell, 20, 25);

  // Wide levels taken below 0xFFFF0000 by a decrement into the hidden part,
  // and from above 2^32 by a cancel-resting and by a decrement of a whole
  // order
  exec_place(env, 3, exec_iceberg(env, ExecWideInst, SideSell, 20, exec_lots(65_535),
                                  exec_lots(32_768)), id);
  exec_place(env, 1, exec_order(env, ExecWideInst, SideSell, 20, exec_lots(1)), id);
  exec_send(env, 2, exec_order(env, ExecWideInst, SideBuy, 20, exec_lots(2), TifIoc, StpDecrement),
            gseq);
  exec_probe(env, "wide, after a decrement", ExecWideInst, SideSell, 20, exec_lots(65_534));
  exec_place(env, 3, exec_iceberg(env, ExecWideInst, SideSell, 20, exec_lots(65_535),
                                  exec_lots(32_768)), id);
  exec_place(env, 1, exec_order(env, ExecWideInst, SideSell, 20, exec_lots(65_535)), id);
  exec_send(env, 2, exec_order(env, ExecWideInst, SideBuy, 20, exec_lots(1), TifIoc,
                               StpCancelResting), gseq);
  exec_probe(env, "wide, from above 2^32 after a cancel-resting", ExecWideInst, SideSell, 20,
             exec_lots(65_534));
  exec_place(env, 3, exec_order(env, ExecWideInst, SideSell, 20, exec_lots(65_535)), id);
  exec_place(env, 1, exec_order(env, ExecWideInst, SideSell, 20, exec_lots(65_534)), id);
  exec_send(env, 2, exec_order(env, ExecWideInst, SideBuy, 20, exec_lots(65_535), TifIoc,
                               StpDecrement), gseq);
  exec_probe(env, "wide, from above 2^32 after a decrement", ExecWideInst, SideSell, 20,
             exec_lots(65_534));

  // Bids of 0x1_FFFC_0002 left at 0xFFFD0002 by an uncross
  exec_call(env, ExecWideInst);
  exec_place(env, 1, exec_order(env, ExecWideInst, SideBuy, 22, exec_lots(65_535)), id);
  exec_place(env, 7, exec_order(env, ExecWideInst, SideBuy, 22, exec_lots(65_535)), id);
  exec_place(env, 0, exec_order(env, ExecWideInst, SideSell, 20, exec_lots(65_535)), id);
  exec_place(env, 8, exec_order(env, ExecWideInst, SideSell, 20, exec_lots(1)), id);
  env.admin(make_state(ExecWideInst, StateContinuous));
  env.drain();
  exec_probe(env, "wide, after an uncross", ExecWideInst, SideBuy, 22, exec_lots(65_534));
endtask

// ----------------------------------------------------------------------------
// Pre-scan of a wide level with iceberg reserve
// ----------------------------------------------------------------------------

// Bids at tick 25 of 65,534 lots showing 7,817, 32,768 lots showing 2,901
// and 3 lots make 0x1_7FFF_7FFF, of which 0x1_561E_A9E0 is hidden. An FOK
// sell of 0xFFFE0001 fills in full from that level in every mode, with or
// without own-group orders on lower ticks.
task automatic exec_prescan_wide_level(crl_tb_env env);
  crl_stp_e modes[5];
  int       gseq;
  longint   id;
  exec_widen(env, ExecWideInst);
  modes = '{StpNone, StpCancelResting, StpCancelAggressor, StpCancelBoth, StpDecrement};
  for (int own = 0; own <= 1; own++) begin
    for (int limit_tick = 20; limit_tick <= 25; limit_tick += 5) begin
      for (int m = -1; m < 5; m++) begin
        string name;
        int    session;
        session = (m < 0) ? 0 : 2;
        name    = $sformatf("wide level FOK, session %0d, %s, limit %0d, %s", session,
                            (m < 0) ? "no mode" : modes[m].name(), limit_tick,
                            own ? "own orders below" : "no own orders");
        if (own) begin
          exec_place(env, 3, exec_order(env, ExecWideInst, SideBuy, 20, exec_lots(32_769)), id);
          exec_place(env, 2, exec_order(env, ExecWideInst, SideBuy, 21, exec_lots(32_767)), id);
        end
        exec_place(env, 1, exec_iceberg(env, ExecWideInst, SideBuy, 25, exec_lots(65_534),
                                        exec_lots(7_817)), id);
        exec_place(env, 8, exec_iceberg(env, ExecWideInst, SideBuy, 25, exec_lots(32_768),
                                        exec_lots(2_901)), id);
        exec_place(env, 7, exec_order(env, ExecWideInst, SideBuy, 25, exec_lots(3)), id);
        exec_send(env, session, exec_pre_scan(env, ExecWideInst, SideSell, limit_tick,
                                              exec_lots(65_535), 0, (m < 0) ? StpNone : modes[m]),
                  gseq);
        exec_expect_whole(env, name, gseq, exec_lots(65_535));
        exec_clear(env, ExecWideInst);
      end
    end
  end
endtask

// ----------------------------------------------------------------------------
// Random books met at their edges
// ----------------------------------------------------------------------------

// Lot counts around bit 31 and the top of the range, or small ones on the
// instrument with a lot of 1
function automatic int unsigned exec_random_lots(crl_tb_env env, int instrument);
  int unsigned picks[$];
  if (env.lot(instrument) == 1) return int'(env.rng.range(1, 40));
  if (env.rng.chance(30)) return int'(env.rng.range(1, 65_535));
  picks = '{1, 2, 3, 32_767, 32_768, 32_769, 65_533, 65_534, 65_535};
  return picks[env.rng.below(picks.size())];
endfunction

// Resting side of the model's book and the aggressor, for +verbose
function automatic void exec_show_book(crl_tb_env env, int instrument, bit side);
  for (int tick = 0; tick < int'(env.cfg.NumTicks); tick++) begin
    int slots[$];
    scoreboard.model.level_orders(instrument, side, tick, slots);
    foreach (slots[i])
      $display("exec random: side %0d tick %0d order %0h session %0d visible %0d hidden %0d peak %0d",
               side, tick, scoreboard.model.make_id(slots[i]), scoreboard.model.orders[slots[i]].session,
               scoreboard.model.orders[slots[i]].visible, scoreboard.model.orders[slots[i]].hidden,
               scoreboard.model.orders[slots[i]].peak);
  end
endfunction

function automatic void exec_show_frame(crl_frame_t frame, int session);
  crl_body_new_t body;
  body = crl_body_new_t'(frame.body);
  $display("exec random: session %0d side %0d type %0d tif %0d stp %0d price %0d quantity %0d aux %0d",
           session, body.side, body.ord_type, body.tif, body.stp_mode, $signed(body.price),
           body.quantity, body.aux_qty);
endfunction

// Quantities at which a first-pass fill, an order's leaves or a level end
// on the resting side, counted in priority order from the model's book
function automatic void exec_edges(crl_tb_env env, int instrument, bit side, ref longint edges[$]);
  longint earlier;
  edges.delete();
  earlier = 0;
  for (int step = 0; step < int'(env.cfg.NumTicks); step++) begin
    int     slots[$];
    int     tick;
    longint visible;
    longint leaves;
    tick = (side == SideSell) ? step : int'(env.cfg.NumTicks) - 1 - step;
    scoreboard.model.level_orders(instrument, side, tick, slots);
    visible = 0;
    leaves  = 0;
    foreach (slots[i]) begin
      visible += scoreboard.model.orders[slots[i]].visible;
      leaves += scoreboard.model.leaves(slots[i]);
      edges.push_back(earlier + visible);
      edges.push_back(earlier + leaves);
    end
    earlier += leaves;
  end
endfunction

// Each round builds a book of up to four levels with icebergs and
// own-group orders, then sends an aggressor or leaves call with a contra
// order whose quantity is one of the book's edges, one lot less or one
// lot more
task automatic exec_random_edges(crl_tb_env env, int rounds);
  int       instruments[3] = '{3, ExecBinaryInst, ExecWideInst};
  int       makers     [4] = '{1, 7, 8, 9};
  crl_stp_e modes      [5] = '{StpNone, StpCancelResting, StpCancelAggressor, StpCancelBoth,
                               StpDecrement};
  exec_widen(env, ExecWideInst);
  exec_widen(env, ExecBinaryInst, ExecBinaryLot);
  for (int round = 0; round < rounds; round++) begin
    int          instrument;
    int unsigned lot;
    longint      largest;
    bit          side;
    bit          auction;
    int          sign;
    int          near;
    int          levels;
    int          session;
    longint      edges[$];
    longint      target;
    crl_stp_e    mode;
    crl_frame_t  frame;
    instrument = instruments[env.rng.below(3)];
    lot        = env.lot(instrument);
    largest    = longint'(lot) * env.inst_table[instrument].max_lots;
    side       = env.rng.chance(50);
    auction    = env.rng.chance(15);
    sign       = (side == SideSell) ? 1 : -1;
    near       = (side == SideSell) ? 18 : 26;
    levels     = env.rng.range(1, 4);
    if (auction) exec_call(env, instrument);

    // Book
    for (int level = 0; level < levels; level++) begin
      int tick;
      tick = near + sign * (2 * level + int'(env.rng.below(2)));
      for (int i = env.rng.range(1, 3); i > 0; i--) begin
        int          owner;
        int unsigned lots;
        owner = env.rng.chance(25) ? (env.rng.chance(50) ? 2 : 3) : makers[env.rng.below(4)];
        lots  = exec_random_lots(env, instrument);
        if (lots > 1 && env.rng.chance(35))
          frame = exec_iceberg(env, instrument, side, tick, lots * lot,
                               int'(env.rng.range(1, int'(lots) - 1)) * lot);
        else frame = exec_order(env, instrument, side, tick, lots * lot);
        env.submit(owner, frame);
      end
    end
    env.drain();

    // Quantity at an edge
    exec_edges(env, instrument, side, edges);
    if (verbose) exec_show_book(env, instrument, side);
    target = edges[env.rng.below(edges.size())] + longint'(lot) * env.rng.range(-1, 1);
    if (target < lot) target = lot;
    if (target > largest) target = largest;

    // Aggressor, or contra order and uncross
    session = env.rng.chance(50) ? 2 : (env.rng.chance(50) ? 0 : 12);
    mode    = env.rng.chance(40) ? StpDecrement : modes[env.rng.below(5)];
    if (session != 2) mode = StpNone;
    if (auction) begin
      frame = exec_order(env, instrument, !side, near + 12 * sign, 32'(target));
      env.submit(0, frame);
      env.admin(make_state(instrument, StateContinuous));
    end else begin
      int limit_tick;
      limit_tick = env.rng.chance(20) ? near : near + 8 * sign;
      case (env.rng.below(4))
        0: frame = exec_order(env, instrument, !side, limit_tick, 32'(target), TifIoc, mode);
        1: frame = exec_order(env, instrument, !side, limit_tick, 32'(target), TifDay, mode);
        2: frame = exec_pre_scan(env, instrument, !side, limit_tick, 32'(target), 0, mode);
        default: begin
          longint quantity;
          quantity = target + longint'(lot) * env.rng.range(0, 3);
          if (quantity > largest) quantity = largest;
          frame = exec_pre_scan(env, instrument, !side, limit_tick, 32'(quantity), 32'(target),
                                mode);
        end
      endcase
      env.submit(session, frame);
    end
    if (verbose) begin
      $display("exec random: round %0d, instrument %0d, %0d edges, target %0d", round, instrument,
               edges.size(), target);
      exec_show_frame(frame, auction ? 0 : session);
    end
    env.drain();
    exec_clear(env, instrument);
  end
  exec_random_summary();
endtask

// Kinds of result the rounds reached, each of which must appear
function automatic void exec_random_summary();
  int counts[string];
  string kinds[$] = '{"refill", "reduce", "self-trade cancel", "short pre-scan", "uncross fill"};
  foreach (kinds[i]) counts[kinds[i]] = 0;
  foreach (scoreboard.journal_log[i])
    foreach (scoreboard.journal_log[i].results[j]) begin
      crl_jrn_result_t result;
      crl_res_flags_t  flags;
      result = scoreboard.journal_log[i].results[j];
      flags  = result.flags;
      if (result.tag == (JrnResultTag | 8'(ResFill)) && flags.refill) counts["refill"]++;
      if (result.tag == (JrnResultTag | 8'(ResReduce))) counts["reduce"]++;
      if (result.tag == (JrnResultTag | 8'(ResCancel)) && result.reason == RsnSelfTrade)
        counts["self-trade cancel"]++;
      if (result.tag == (JrnResultTag | 8'(ResReject)) &&
          result.reason inside {RsnFokUnfilled, RsnMinQtyUnmet})
        counts["short pre-scan"]++;
      if (result.tag == (JrnResultTag | 8'(ResAuctionFill))) counts["uncross fill"]++;
    end
  foreach (kinds[i]) begin
    $display("exec random: %0d records of kind %s", counts[kinds[i]], kinds[i]);
    if (counts[kinds[i]] == 0) tb_error($sformatf("exec random: no %s was made", kinds[i]));
  end
endfunction

// ----------------------------------------------------------------------------
// Main
// ----------------------------------------------------------------------------

task automatic exec_run(crl_tb_env env, string name, int unsigned seed);
  env.seed               = seed;
  env.rng                = new(longint'(seed));
  env.skew_ns            = 2000;
  env.offset_max_ns      = 0;
  env.link_delay_max     = 0;
  env.heartbeat_interval = 40;
  env.port_timeout       = 1_000_000;
  env.build_tables();
  env.randomize_links();
  for (int port = 0; port < int'(NumPorts); port++) begin
    port_heartbeat_interval[port] = env.heartbeat_interval;
    port_heartbeat_offset[port]   = 0;
    port_slow_interval[port]      = 0;
  end
  env.backpressure(100, 0, 100, 2);
  fork
    env.host_pointer_loop();
  join_none
  if ($value$plusargs("error_limit=%d", error_limit))
    $display("exec: error limit %0d", error_limit);
  env.apply_reset();
  env.configure();
  case (name)
    "top_exec_fill_edges":     exec_fill_edges(env);
    "top_exec_iceberg_refill": exec_iceberg_refill(env);
    "top_exec_stp_decrement":  exec_stp_decrement(env);
    "top_exec_stp_sweep":      exec_stp_sweep(env);
    "top_exec_prescan":        exec_prescan(env);
    "top_exec_uncross_volume": exec_uncross_volume(env);
    "top_exec_sweep_slots":    exec_sweep_slots(env);
    "top_exec_level_carry":    exec_level_carry(env);
    "top_exec_level_writes":   exec_level_writes(env);
    "top_exec_random_edges":   exec_random_edges(env, 300);
    "top_exec_prescan_wide_level": exec_prescan_wide_level(env);
    default:                   $fatal(1, "unknown test %s", name);
  endcase
  env.drain(200_000, "the end of the test");
  check_report_drop(env, "exec");
  scoreboard.finish();
endtask
