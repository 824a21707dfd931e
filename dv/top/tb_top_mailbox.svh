// ============================================================================
// tb_top_mailbox.svh
// Mailbox frames typed as journal record tags
// ============================================================================

// Trading state change of instrument 0 under another type byte
function crl_frame_t retyped_state(logic [7:0] msg_type);
  crl_frame_t frame;
  frame                 = make_state(0, StateContinuous);
  frame.header.msg_type = msg_type;
  return frame;
endfunction

// Latest journaled message of a type, or -1
function int last_of_type(logic [7:0] msg_type);
  for (int i = scoreboard.journal_log.size() - 1; i >= 0; i--)
  if (scoreboard.journal_log[i].frame.header.msg_type == msg_type)
    return int'(scoreboard.journal_log[i].gseq);
  return -1;
endfunction

function void expect_gseq(string what, int seen, int expected);
  if (seen != expected)
    tb_error($sformatf("record types: %s journaled as gseq %0d, expected %0d", what, seen, expected
             ));
endfunction

// Each doorbell ends with pslverr, because admin() asks the model, and
// leaves the mailbox empty with the data words as written
task refuse_tagged(logic [7:0] tags[$]);
  crl_frame_t frame;
  logic [31:0] status;
  foreach (tags[i]) begin
    frame                = retyped_state(tags[i]);
    frame.header.session = 16'(admin_session);
    if (!scoreboard.model.doorbell_refused(frame))
      tb_error($sformatf("record types: the model queues a frame of type %02h", tags[i]));
    admin(frame);
    expect_reg("MAILBOX_CTRL", 32'h0);
    for (int word = 0; word < 8; word++) expect_reg("MAILBOX_DATA0", frame[32*word+:32], word);
    read_reg("STATUS", status);
    if (status[4])
      tb_error($sformatf("record types: STATUS %08h full after a refused type %02h", status, tags[i]
               ));
  end
endtask

// Nothing of a refused frame reaches the ring, the counters or the outputs
task expect_nothing_queued(int unsigned messages);
  wait_cycles(2000);
  drain(100_000, "the refused doorbells");
  if (scoreboard.messages != messages)
    tb_error($sformatf(
             "record types: %0d messages journaled, expected %0d", scoreboard.messages, messages));
  expect_reg("WRITE_PTR", 32'(ring_end()));
  expect_reg("COMMIT_PTR", 32'(ring_end()));
  expect_counter("RELEASE_MSG", longint'(scoreboard.messages));
  expect_counter("RETIRE_MSG", longint'(scoreboard.messages));
  expect_counter("FRONT_REJECT", longint'(scoreboard.count_front_reject));
  expect_counter("FEED_EVENT", longint'(scoreboard.feed_log.size()));
endtask

// Every type byte from JrnResultTag up is a record tag, which the mailbox
// must refuse. The replay then meets only the records of queued frames.
task test_admin_record_types();
  logic            [ 7:0] tags       [$];
  logic            [31:0] status;
  longint unsigned        end_offset;
  longint unsigned        stopped;
  int unsigned            messages;
  int unsigned            buy_seq;
  int unsigned            sell_seq;
  longint                 buy_id;
  tags = '{8'h80, 8'h8D, 8'h8E, 8'hFE, 8'hFF};

  // Instrument 0 in continuous, sessions 0 and 1, and a resting buy of 5
  // at 1001 as message 5
  inst_table[0] = '{
      defined: 1,
      channel: 0,
      base_price: 1000,
      tick_size: 1,
      lot_size: 1,
      band_ticks: 0,
      max_lots: 1000
  };
  configure_registers();
  admin(make_inst_define(0, inst_table[0]));
  admin(make_state(0, StateContinuous));
  admin(make_session_define(0, session_table[0]));
  admin(make_session_define(1, session_table[1]));
  drain(100_000, "configuration");
  buy_seq = links[0].next_seq;
  submit(0, limit(0, SideBuy, 1, 5));
  drain();
  expect_gseq("the resting buy", journal_gseq(0, buy_seq, MsgNewOrder), 5);
  buy_id = need_resting(0, 0, 1);

  // Refused doorbells
  refuse_tagged(tags);
  expect_nothing_queued(5);

  // A state change, an unknown type below the tags and a sell of 2 into the
  // buy, with one more tag refused while the sell is in flight. The sell
  // waits for the mailbox frames, which are stamped only on entering the
  // sequencer.
  admin(make_state(0, StateContinuous));
  admin(retyped_state(8'h7F));
  drain();
  sell_seq = links[1].next_seq;
  submit(1, limit(0, SideSell, 1, 2), 0);
  refuse_tagged('{8'hFF});
  drain();
  expect_gseq("the state change after the refusals", last_state_change(0, StateContinuous), 6);
  expect_gseq("type 7F", last_of_type(8'h7F), 7);
  expect_first_reason("record types, type 7F", 7, RsnMalformed);
  expect_gseq("the sell", journal_gseq(1, sell_seq, MsgNewOrder), 8);
  expect_records("record types, sell of 2", 8,
                 '{record_of_kind(ResFill, buy_id, 1001, 2, SideBuy)});
  expect_nothing_queued(8);

  // Reset and replay of the ring up to the commit pointer
  end_offset = ring_end();
  messages   = scoreboard.messages;
  check_commit_pointer();
  reset_engine_only(20);
  restore_settings(end_offset);
  start_replay(end_offset, 1'b0);
  wait_replay(messages, 1'b0);
  read_reg("STATUS", status);
  if (status != 32'h5)
    tb_error($sformatf("record types: STATUS %08h after replay, expected 00000005", status));
  read_replay_seq(stopped);
  if (stopped != scoreboard.last_gseq)
    tb_error(
        $sformatf(
        "record types: REPLAY_SEQ %0d after replay, expected %0d", stopped, scoreboard.last_gseq));
  end_replay();
  check_commit_pointer();
  $display("record types: %0d messages replayed, ring end %0h", messages, end_offset);

  // The remaining 3 of the buy trade after replay, and the next frames take
  // the next sequence numbers
  refuse_tagged('{8'h80});
  admin(make_state(0, StateContinuous));
  drain();
  sell_seq = links[1].next_seq;
  submit(1, limit(0, SideSell, 1, 3));
  drain(100_000, "the messages after replay");
  expect_gseq("the state change after replay", last_state_change(0, StateContinuous),
              int'(messages) + 1);
  expect_gseq("the sell after replay", journal_gseq(1, sell_seq, MsgNewOrder), int'(messages) + 2);
  expect_records("record types, sell of 3 after replay", int'(messages) + 2,
                 '{record_of_kind(ResFill, buy_id, 1001, 3, SideBuy)});
  if (find_resting(0, 0, 1) >= 0) tb_error("record types: the buy still rests after replay");
endtask
