// ============================================================================
// tb_top_pkg.sv
// Top-level test environment and scenarios
// ============================================================================

package tb_top_pkg;

  import crl_pkg::*;
  import crl_tb_pkg::*;

`ifdef CRL_TB_REGS_DPI
  import "DPI-C" function int crl_reg_offset(input string name);
  import "DPI-C" function int crl_counter_index(input string name);
`endif

  // Targets of the requirements
  localparam longint unsigned LatencyTarget          = 48;
  localparam real             InterleavedTarget      = 4.0;
  localparam real             SingleInstrumentTarget = 16.0;
  localparam real             FillTarget             = 4.0;
  localparam real             RateTolerance          = 0.01;

  // Host memory read side and test writes, passed on by tb_top
  typedef struct {
    longint unsigned address;
    bit [127:0]      data;
  } tb_poke_t;

  int unsigned     host_ar_ready_percent = 100;
  int unsigned     host_r_valid_percent  = 100;
  int unsigned     host_r_delay_max;
  longint unsigned host_read_error_bursts[$];
  bit              host_read_error_always;
  bit              host_reads_allowed;
  longint unsigned host_read_bursts;
  longint unsigned host_read_errors_sent;
  bit              host_irq;
  tb_poke_t        host_pokes[$];

  class crl_tb_env;

    crl_cfg_t cfg;
    int       admin_session;
    int       mid_tick;

    function new(crl_cfg_t configuration);
      cfg           = configuration;
      admin_session = int'(cfg.NumSessions) - 1;
      mid_tick      = int'(cfg.NumTicks) / 2;
      reg_table();
    endfunction

    // -------------------------------------------------------------------------
    // Registers
    // -------------------------------------------------------------------------

    logic [15:0] reg_address[string];

    function void reg_table();
      string names[$];
      names = '{
          "ID",
          "STATUS",
          "IRQ_STATUS",
          "IRQ_ENABLE",
          "SKEW",
          "FUTURE_BOUND",
          "IDLE_BOUND",
          "PORT_TIMEOUT",
          "RING_BASE_LOW",
          "RING_BASE_HIGH",
          "RING_SIZE",
          "HOST_READ_PTR",
          "WRITE_PTR",
          "COMMIT_PTR",
          "JOURNAL_CTRL",
          "REPLAY_CTRL",
          "REPLAY_BEGIN",
          "REPLAY_END",
          "INDICATIVE",
          "PORT_FAILED",
          "COD_REQUEST",
          "MAILBOX_CTRL",
          "MAILBOX_DATA0",
          "COUNTER_BASE"
      };
`ifdef CRL_TB_REGS_DPI
      foreach (names[i]) begin
        int offset;
        offset = crl_reg_offset(names[i]);
        if (offset < 0) $fatal(1, "register %s missing from the register header", names[i]);
        reg_address[names[i]] = 16'(offset);
      end
`else
      reg_address = '{
          "ID": RegId,
          "STATUS": RegStatus,
          "IRQ_STATUS": RegIrqStatus,
          "IRQ_ENABLE": RegIrqEnable,
          "SKEW": RegSkew,
          "FUTURE_BOUND": RegFutureBound,
          "IDLE_BOUND": RegIdleBound,
          "PORT_TIMEOUT": RegPortTimeout,
          "RING_BASE_LOW": RegRingBaseLow,
          "RING_BASE_HIGH": RegRingBaseHigh,
          "RING_SIZE": RegRingSize,
          "HOST_READ_PTR": RegHostReadPtr,
          "WRITE_PTR": RegWritePtr,
          "COMMIT_PTR": RegCommitPtr,
          "JOURNAL_CTRL": RegJournalCtrl,
          "REPLAY_CTRL": RegReplayCtrl,
          "REPLAY_BEGIN": RegReplayBegin,
          "REPLAY_END": RegReplayEnd,
          "INDICATIVE": RegIndicative,
          "PORT_FAILED": RegPortFailed,
          "COD_REQUEST": RegCodRequest,
          "MAILBOX_CTRL": RegMailboxCtrl,
          "MAILBOX_DATA0": RegMailboxData,
          "COUNTER_BASE": RegCounterBase
      };
      foreach (names[i])
      if (!reg_address.exists(names[i])) $fatal(1, "no address for register %s", names[i]);
`endif
    endfunction

    task transfer(bit write, logic [15:0] address, logic [31:0] data, output logic [31:0] read_data,
                  input bit expect_error);
      longint unsigned ticket;
      ticket = apb_issued;
      apb_issued++;
      apb_requests.push_back('{write: write, address: address, data: data,
                             expect_error: expect_error});
      while (apb_served <= ticket) @(tick);
      read_data = apb_responses[ticket];
      apb_responses.delete(ticket);
    endtask

    task write_reg(string name, logic [31:0] data, bit expect_error = 0, int unsigned index = 0);
      logic [31:0] unused;
      transfer(1'b1, reg_address[name] + 16'(4 * index), data, unused, expect_error);
    endtask

    task read_reg(string name, output logic [31:0] data, input bit expect_error = 0,
                  input int unsigned index = 0);
      transfer(1'b0, reg_address[name] + 16'(4 * index), '0, data, expect_error);
    endtask

    // Counters are read low word first; the low read snapshots the high word
    task read_counter(string name, output longint unsigned value);
      logic [31:0] low;
      logic [31:0] high;
      int unsigned index;
`ifdef CRL_TB_REGS_DPI
      index = crl_counter_index(name);
`else
      index = (name == "JOURNAL_RETRY") ? 12 : (name == "RETIRE_MSG") ? 9 : 0;
`endif
      read_reg("COUNTER_BASE", low, 0, 2 * index);
      read_reg("COUNTER_BASE", high, 0, 2 * index + 1);
      value = {high, low};
    endtask

    task mailbox(crl_frame_t frame, bit expect_error = 0);
      logic [31:0] status;
      int unsigned polls;
      polls = 0;
      do begin
        read_reg("MAILBOX_CTRL", status);
        polls++;
        if (polls > 20000) $fatal(1, "APB: mailbox stays full");
      end while (status[1]);
      for (int word = 0; word < 8; word++) write_reg("MAILBOX_DATA0", frame[32*word+:32], 0, word);
      write_reg("MAILBOX_CTRL", 32'h1, expect_error);
    endtask

    // Host software: tells the engine how far the ring has been read
    task host_pointer_loop();
      longint unsigned written;
      written = 0;
      forever begin
        repeat (100) @(tick);
        if (reset_request) written = 0;
        else if (!hold_read_pointer && scoreboard.ring.position != written) begin
          written = scoreboard.ring.position;
          write_reg("HOST_READ_PTR", 32'(written));
          scoreboard.ring.host_pointer_written(written);
        end
      end
    endtask

    // -------------------------------------------------------------------------
    // Testbench configuration
    // -------------------------------------------------------------------------

    typedef struct {
      int          port;
      int          offset;
      int unsigned next_seq;
    } tb_link_t;

    crl_tb_rng       rng;
    int unsigned     seed;
    tb_inst_def_t    inst_table         [];
    tb_session_def_t session_table      [];
    tb_link_t        links              [];
    int              traffic_sessions   [$ ];
    int              inst_count;
    int              session_count;
    int              skew_ns;
    int              offset_max_ns;
    int              link_delay_max;
    int              heartbeat_interval;
    bit              hold_read_pointer;
    bit              traffic_stop;
    int unsigned     port_timeout;

    function int lot(int instrument);
      return int'(inst_table[instrument].lot_size);
    endfunction

    function int price_at(int instrument, int tick);
      return inst_table[instrument].base_price + tick * int'(inst_table[instrument].tick_size);
    endfunction

    // Instruments: plain ones, one with a lot of 10 (1) and one with a band (2)
    function void build_tables();
      inst_count    = (cfg.NumInstruments < 16) ? cfg.NumInstruments : 16;
      session_count = (cfg.NumSessions - 1 < 32) ? cfg.NumSessions - 1 : 32;
      inst_table    = new[cfg.NumInstruments];
      session_table = new[cfg.NumSessions];
      links         = new[cfg.NumSessions + 1];
      for (int i = 0; i < inst_count; i++) begin
        inst_table[i] = '{
            defined: 1,
            channel: i % 4,
            base_price: 1000 + 1000 * i,
            tick_size: 5,
            lot_size: 1,
            band_ticks: 0,
            max_lots: 1000
        };
      end
      if (!single_instrument()) begin
        inst_table[1].lot_size   = 10;
        inst_table[1].max_lots   = 50;
        inst_table[2].band_ticks = 4;
      end
      for (int s = 0; s < int'(cfg.NumSessions); s++) begin
        session_table[s] = '{
            defined: (s < session_count),
            enable: 1,
            port: s % cfg.NumPorts,
            permissions: 'hF,
            notional_limit: 64'h0000_00FF_FFFF_FFFF,
            stp_group: 0,
            throttle_rate: 0,
            throttle_burst: 0,
            cancel_on_disconnect: 1
        };
        links[s] = '{port: s % cfg.NumPorts, offset: 0, next_seq: 1};
      end
      links[cfg.NumSessions]          = '{port: 0, offset: 0, next_seq: 1};

      // Sessions with special settings
      session_table[2].stp_group      = 7;
      session_table[3].stp_group      = 7;
      session_table[4].throttle_burst = 2;
      session_table[4].throttle_rate  = 1;
      session_table[5].permissions    = 1 << PermTrade;
      session_table[6].notional_limit = 100_000;
      session_table[13].enable        = 0;
      traffic_sessions                = '{0, 1, 2, 3, 7, 8, 9, 10, 11, 12};
    endfunction

    // Builds with fewer than 8 instruments run the tests that adapt on
    // instrument 0 alone
    function bit single_instrument();
      return cfg.NumInstruments < 8;
    endfunction

    function int on_build(int instrument);
      return single_instrument() ? 0 : instrument;
    endfunction

    function void randomize_links();
      for (int s = 0; s < int'(cfg.NumSessions); s++)
      links[s].offset = (offset_max_ns == 0) ? 0 : rng.range(-offset_max_ns, offset_max_ns);
    endfunction

    // -------------------------------------------------------------------------
    // Sending
    // -------------------------------------------------------------------------

    // Sequenced frame of a session, with its next session sequence number
    function void submit(int session, crl_frame_t frame, int delay = -1, int port = -1);
      tb_item_t item;
      frame.header.session     = 16'(session);
      frame.header.session_seq = links[session].next_seq;
      links[session].next_seq++;
      if (delay < 0) delay = int'(rng.below(link_delay_max + 1));
      item = make_item(frame, ExpSequenced, RsnNone, links[session].offset, delay);
      port_queue[(port<0)?links[session].port : port].push_back(item);
    endfunction

    // Frame that ingress must reject; the session sequence number is not used up
    function void submit_reject(int session, crl_frame_t frame, crl_reason_e reason, int port = -1,
                                bit keep_seq = 0);
      tb_item_t item;
      frame.header.session = 16'(session);
      if (!keep_seq)
        frame.header.session_seq = (session < int'(cfg.NumSessions)) ? links[session].next_seq : 1;
      item =
          make_item(frame, (reason == RsnUnknownSession) ? ExpSilent : ExpRejected, reason, 0, 0);
      port_queue[(port<0)?links[session].port : port].push_back(item);
    endfunction

    function void submit_raw(int port, crl_frame_t frame, tb_expect_e expectation,
                             crl_reason_e reason, int tlast_beat = 3, int beats = 4);
      tb_item_t item;
      item            = make_item(frame, expectation, reason, 0, 0);
      item.stamp      = 1'b0;
      item.tlast_beat = tlast_beat;
      item.beats      = beats;
      port_queue[port].push_back(item);
    endfunction

    function crl_frame_t limit(int instrument, bit side, int tick, int quantity,
                               crl_tif_e tif = TifDay, crl_stp_e stp = StpNone);
      return make_new_order(0, 0, instrument, side, OrdLimit, tif, price_at(instrument, tick),
                            quantity, 0, 0, stp);
    endfunction

    // A refused doorbell queues nothing, so the scoreboard expects nothing
    task admin(crl_frame_t frame);
      frame.header.session = 16'(admin_session);
      if (scoreboard.model.doorbell_refused(frame)) begin
        mailbox(frame, 1'b1);
        return;
      end
      scoreboard.admin_sent(frame);
      mailbox(frame);
    endtask

    // Heartbeats do not count as traffic
    function bit ports_idle();
      for (int port = 0; port < int'(cfg.NumPorts); port++) begin
        if (port_busy[port]) return 1'b0;
        foreach (port_queue[port][i])
        if (port_queue[port][i].frame.header.msg_type != MsgHeartbeat) return 1'b0;
      end
      return 1'b1;
    endfunction

    task wait_cycles(int count);
      repeat (count) @(tick);
    endtask

    task wait_refill_boundary();
      while (now_ns % 1024 > 64) @(tick);
    endtask

    // Waits until every frame is out and every expected output is matched
    task drain(int timeout = 200_000, string what = "outputs");
      int quiet;
      int waited;
      quiet  = 0;
      waited = 0;

      // After a mismatch the engine and the model disagree on what is still
      // due, so a shorter wait keeps a failing run brief
      if (error_count != 0 && timeout > 20_000) timeout = 20_000;
      while (quiet < 100) begin
        @(tick);
        waited++;
        if (verbose && waited % 10_000 == 0)
          $display(
              "drain: %0d cycles, ports idle %0b, scoreboard idle %0b",
              waited,
              ports_idle(),
              scoreboard.idle()
          );
        if (ports_idle() && scoreboard.idle()) quiet++;
        else quiet = 0;
        if (waited > timeout) begin
          tb_error($sformatf(
                   "timeout after %0d cycles waiting for %s (%0d frames unjournaled, %0d mailbox frames, %0d reports and %0d feed events expected, %0d reports and %0d feed events unmatched)",
                   timeout,
                   what,
                   scoreboard.sequenced.size(),
                   scoreboard.admin.size(),
                   scoreboard.expected_reports.size(),
                   scoreboard.expected_feed.size(),
                   scoreboard.observed_reports.size(),
                   scoreboard.observed_feed.size()
                   ));
          return;
        end
      end

      // Quiet checkpoint: the feed-rebuilt books must equal the model's
      void'(scoreboard.book.compare_model());
    endtask

    // -------------------------------------------------------------------------
    // Reset and configuration
    // -------------------------------------------------------------------------

    task flush_ports();
      for (int port = 0; port < int'(cfg.NumPorts); port++) port_queue[port].delete();
    endtask

    task apply_reset(int cycles = 16, bit restart_time = 0, bit first_cycle_access = 0);
      traffic_stop  = 1'b1;
      reset_request = 1'b1;
      @(tick);
      flush_ports();
      scoreboard.reset();
      if (restart_time) time_restart = 1'b1;
      for (int s = 0; s <= int'(cfg.NumSessions); s++) links[s].next_seq = 1;
      repeat (cycles - 1) @(tick);

      // Frames offered from the first cycle after reset must wait for the walk
      if (first_cycle_access) begin
        early_access = 1'b1;
        for (int port = 0; port < int'(cfg.NumPorts); port++)
        port_queue[port].push_back(make_item(
                                   make_header(MsgHeartbeat, 0, 0), ExpSilent, RsnNone, 0, 0));
      end
      reset_request = 1'b0;
      @(tick);
      traffic_stop = 1'b0;
      @(tick);
      early_access = 1'b0;
    endtask

    task wait_init();
      logic [31:0] status;
      int          polls;
      polls = 0;
      do begin
        read_reg("STATUS", status);
        polls++;
        if (polls > int'(init_walk_cycles(cfg)) / 2 + 2000)
          $fatal(1, "initialization walk did not finish (STATUS %0h)", status);
      end while (!status[0]);
    endtask

    task configure_registers(int skew = 2000, bit durable = 0, longint unsigned ring_size = 1 << 20,
                             int retry_limit = 4);
      logic [31:0] id;
      wait_init();
      read_reg("ID", id);
      if (id != DeviceId) tb_error($sformatf("ID register reads %0h", id));
      skew_ns = skew;
      write_reg("SKEW", 32'(skew));
      write_reg("PORT_TIMEOUT", port_timeout);
      write_reg("RING_BASE_LOW", 32'(RingBase));
      write_reg("RING_BASE_HIGH", 32'(RingBase >> 32));
      write_reg("RING_SIZE", 32'(ring_size));
      write_reg("HOST_READ_PTR", 0);
      write_reg("JOURNAL_CTRL", (32'(durable) << 8) | 32'(retry_limit));
      mem_ring_base             = RingBase;
      scoreboard.ring.ring_size = ring_size;
      scoreboard.durable        = durable;
    endtask

    task configure(int skew = 2000, bit durable = 0, longint unsigned ring_size = 1 << 20,
                   int retry_limit = 4);
      configure_registers(skew, durable, ring_size, retry_limit);
      for (int i = 0; i < inst_count; i++) admin(make_inst_define(i, inst_table[i]));
      for (int s = 0; s < session_count; s++) admin(make_session_define(s, session_table[s]));
      for (int i = 0; i < inst_count; i++) admin(make_state(i, StateContinuous));
      if (!single_instrument()) admin(make_ref_price(2, price_at(2, mid_tick)));
      drain(100_000, "configuration");
    endtask

    // The book is emptied first, because a definition is refused while
    // orders of the instrument rest
    task redefine(int instrument, int unsigned lot_size, int unsigned max_lots,
                  int unsigned band_ticks);
      drain();
      admin(make_admin_mass(instrument));
      drain();
      inst_table[instrument].lot_size   = lot_size;
      inst_table[instrument].max_lots   = max_lots;
      inst_table[instrument].band_ticks = band_ticks;
      admin(make_inst_define(instrument, inst_table[instrument]));
      admin(make_state(instrument, StateContinuous));
      if (band_ticks != 0) admin(make_ref_price(instrument, price_at(instrument, mid_tick)));
      drain();
    endtask

    // -------------------------------------------------------------------------
    // Traffic
    // -------------------------------------------------------------------------

    // Resting order of a session in the model, or -1
    function longint pick_order(int session);
      int start;
      start = int'(rng.below(cfg.NumOrders));
      for (int i = 0; i < 512 && i < int'(cfg.NumOrders); i++) begin
        int slot;
        slot = (start + i) % cfg.NumOrders;
        if (scoreboard.model.orders[slot].in_use && scoreboard.model.orders[slot].session == session)
          return longint'(scoreboard.model.make_id(slot));
      end
      return -1;
    endfunction

    task random_traffic(int messages, int instruments, int gap_max = 4, bit rich = 1);
      for (int n = 0; n < messages && !traffic_stop; n++) begin
        int         session;
        int         instrument;
        int         kind;
        int         level;
        int         quantity;
        bit         side;
        longint     order_id;
        crl_frame_t frame;
        int         waited;
        session    = traffic_sessions[rng.below(traffic_sessions.size())];
        instrument = (instruments == 1) ? 0 : int'(rng.below(instruments));
        waited = 0;
        while (port_queue[links[session].port].size() > 6 && !traffic_stop) begin
          @(tick);
          waited++;
          if (waited == 50_000) begin
            tb_error($sformatf(
                     "port %0d took no frame for 50000 cycles after %0d messages (%0d journaled, %0d accepted frames unjournaled)",
                     links[session].port,
                     n,
                     scoreboard.messages,
                     scoreboard.sequenced.size()
                     ));
            traffic_stop = 1'b1;
          end
        end
        if (traffic_stop) break;
        side     = rng.chance(50);
        level    = int'(mid_tick) + (side == SideBuy ? rng.range(-6, 2) : rng.range(-2, 6));
        quantity = rng.range(1, 20) * lot(instrument);
        kind     = int'(rng.below(100));
        order_id = -1;
        if (kind >= 70) order_id = pick_order(session);
        if (kind >= 70 && order_id >= 0) begin
          int slot;
          slot       = int'(order_id & ((1 << id_slot_w(cfg)) - 1));
          instrument = scoreboard.model.orders[slot].instrument;
          if (rng.chance(5)) order_id ^= longint'(1) << id_slot_w(cfg);
          if (kind < 85) begin
            frame = make_cancel(0, 0, instrument, 32'(order_id));
          end else begin
            level = scoreboard.model.orders[slot].tick + (rng.chance(50) ? 0 : rng.range(-2, 2));
            if (level < 0) level = 0;
            frame = make_modify(
                0,
                0,
                instrument,
                32'(order_id),
                price_at(
                    instrument, level
                ),
                rng.range(
                    1, 25
                ) * lot(
                    instrument)
            );
          end
        end else if (kind < 10 && instrument != 2) begin
          frame = make_new_order(0, 0, instrument, side, OrdMarket, TifIoc, 0, quantity);
        end else if (kind < 25) begin
          frame = limit(instrument, side, level, quantity, TifIoc);
        end else if (rich && kind < 30) begin
          frame = make_new_order(0, 0, instrument, side, OrdLimit, TifFok,
                                 price_at(instrument, level), quantity);
        end else if (rich && kind < 36 && cfg.EnIceberg) begin
          frame = make_new_order(
              0,
              0,
              instrument,
              side,
              OrdIceberg,
              TifDay,
              price_at(
                  instrument, level
              ),
              quantity * 3,
              quantity
          );
        end else if (rich && kind < 70 && session inside {2, 3} && cfg.EnStp) begin
          // Sessions 2 and 3 share a self-trade group. Each of their day limits
          // carries a mode, so that every mode meets resting orders of the group.
          frame = limit(
              instrument,
              side,
              level,
              quantity,
              TifDay,
              crl_stp_e'(rng.range(
                  StpCancelResting, StpDecrement))
          );
        end else begin
          frame = limit(instrument, side, level, quantity);
        end
        submit(session, frame);
        if (verbose)
          $display(
              "traffic: message %0d session %0d type %0h at cycle %0d",
              n,
              session,
              frame.header.msg_type,
              cycle
          );
        if (n % 500 == 499)
          $display(
              "traffic: %0d messages sent, %0d journaled at cycle %0d",
              n + 1,
              scoreboard.messages,
              cycle
          );
        if (gap_max != 0) wait_cycles(int'(rng.below(gap_max + 1)));
      end
    endtask

    bit traffic_running;

    // Background traffic; the host pointer process is a sibling, so tests
    // wait on this flag rather than on the whole fork
    task start_traffic(int messages, int instruments, int gap_max, bit rich);
      traffic_running = 1'b1;
      fork
        begin
          random_traffic(messages, instruments, gap_max, rich);
          traffic_running = 1'b0;
        end
      join_none
    endtask

    task wait_traffic();
      while (traffic_running) @(tick);
    endtask

    // Random backpressure on every output
    task backpressure(int ready_percent, int gap_percent, int axi_percent, int b_delay);
      for (int port = 0; port < int'(cfg.NumPorts); port++) begin
        port_ready_percent[port] = ready_percent;
        port_gap_percent[port]   = gap_percent;
      end
      feed_ready_percent   = ready_percent;
      mem_aw_ready_percent = axi_percent;
      mem_w_ready_percent  = axi_percent;
      mem_b_ready_percent  = axi_percent;
      mem_b_delay_max      = b_delay;
    endtask

    // -------------------------------------------------------------------------
    // Checks used by several tests
    // -------------------------------------------------------------------------

    function longint find_resting(int session, int instrument, int tick);
      for (int slot = 0; slot < int'(cfg.NumOrders); slot++)
      if (scoreboard.model.orders[slot].in_use && scoreboard.model.orders[slot].session == session &&
            scoreboard.model.orders[slot].instrument == instrument &&
            scoreboard.model.orders[slot].tick == tick)
        return longint'(scoreboard.model.make_id(slot));
      return -1;
    endfunction

    function longint need_resting(int session, int instrument, int tick);
      longint id;
      id = find_resting(session, instrument, tick);
      if (id < 0)
        tb_error(
            $sformatf(
            "setup: no resting order of session %0d on %0d at tick %0d", session, instrument, tick
            ));
      return id;
    endfunction

    // Result kinds that the model gave a message, found by session and seq
    function int journal_gseq(int session, int unsigned seq, crl_msg_type_e msg_type);
      foreach (scoreboard.journal_log[i])
      if (scoreboard.journal_log[i].frame.header.session == session &&
            scoreboard.journal_log[i].frame.header.session_seq == seq &&
            scoreboard.journal_log[i].frame.header.msg_type == msg_type)
        return int'(scoreboard.journal_log[i].gseq);
      return -1;
    endfunction

    task expect_status_bit(string name, int bit_index, bit value, int timeout);
      logic [31:0] data;
      int          waited;
      waited = 0;
      forever begin
        read_reg(name, data);
        if (data[bit_index] == value) return;
        waited++;
        if (waited > timeout) begin
          tb_error(
              $sformatf(
              "%s bit %0d stays %0b (register reads %08h)", name, bit_index, data[bit_index], data
              ));
          return;
        end
        wait_cycles(20);
      end
    endtask


    // ============================================================================
    // tb_top_tests.svh
    // Top-level test scenarios
    // ============================================================================

    // -------------------------------------------------------------------------
    // Basic traffic
    // -------------------------------------------------------------------------

    task test_smoke();
      int unsigned earlier;
      configure();
      submit(1, limit(0, SideSell, mid_tick, 10));
      drain();
      earlier = scoreboard.matched_feed;
      submit(0, limit(0, SideBuy, mid_tick, 10));
      drain();
      if (scoreboard.matched_feed < earlier + 1 || scoreboard.matched_reports < 3)
        tb_error($sformatf(
                 "smoke: %0d reports and %0d feed events matched, expected at least 3 and 2",
                 scoreboard.matched_reports,
                 scoreboard.matched_feed
                 ));
    endtask

    task test_random(int instruments, int messages);
      int unsigned ready;
      void'($value$plusargs("messages=%d", messages));
      ready = 60;
      void'($value$plusargs("ready=%d", ready));
      configure();
      backpressure(ready, 20, 60, 30);
      random_traffic(messages, instruments);
      drain(400_000);
      if (scoreboard.messages < messages / 2)
        tb_error($sformatf("random: only %0d messages journaled", scoreboard.messages));
    endtask

    // -------------------------------------------------------------------------
    // Error cases
    // -------------------------------------------------------------------------

    task test_errors();
      crl_frame_t frame;
      crl_body_new_t body;
      longint id;
      int lot_inst;
      int state_inst;
      int band_inst;
      int book_inst;
      int other_inst;
      configure();

      // Ingress field checks
      frame = limit(0, SideBuy, 10, 5);
      frame.header.msg_type = MsgInstDefine;
      submit_reject(0, frame, RsnMalformed);
      frame = limit(0, SideBuy, 10, 5);
      frame.header.flags = 8'h01;
      submit_reject(0, frame, RsnMalformed);
      frame = limit(0, SideBuy, 10, 5);
      body = frame.body;
      body.reserved = 6'h1;
      frame.body = body;
      submit_reject(0, frame, RsnMalformed);
      drain();
      frame = limit(0, SideBuy, 10, 5);
      frame.header.session = 0;
      frame.header.session_seq = links[0].next_seq;
      frame.timestamp = now_ns + 64'd100;
      submit_raw(0, frame, ExpRejected, RsnMalformed, 1, 2);
      drain();
      frame.timestamp = now_ns + 64'd100;
      submit_raw(0, frame, ExpRejected, RsnMalformed, 5, 6);
      drain();

      // Session stage
      submit_reject(cfg.NumSessions, limit(0, SideBuy, 10, 5), RsnUnknownSession, 0);
      submit_reject(admin_session, limit(0, SideBuy, 10, 5), RsnSessionDisabled, 0);
      submit_reject(13, limit(0, SideBuy, 10, 5), RsnSessionDisabled);
      submit_reject(0, limit(0, SideBuy, 10, 5), RsnWrongPort, 1);
      frame = limit(0, SideBuy, 10, 5);
      frame.header.session_seq = links[0].next_seq + 3;
      submit_reject(0, frame, RsnSeqGap, -1, 1);
      drain();
      submit(0, limit(0, SideBuy, 10, 5));
      frame = limit(0, SideBuy, 10, 5);
      frame.header.session_seq = links[0].next_seq - 1;
      port_queue[0].push_back(make_item(frame, ExpSilent, RsnNone, 0, 0));
      drain();

      // Throttle: a burst of two tokens, refilled one per 1,024 ns. The three
      // frames start just after a refill boundary, so no token comes back
      // between them.
      wait_refill_boundary();
      submit(4, limit(0, SideBuy, 11, 5), 0);
      submit(4, limit(0, SideBuy, 11, 5), 0);
      submit_reject(4, limit(0, SideBuy, 11, 5), RsnThrottled);
      drain();

      // Timestamps
      submit(0, limit(0, SideBuy, 10, 5));
      drain();
      frame = limit(0, SideBuy, 10, 5);
      frame.header.session = 0;
      frame.header.session_seq = links[0].next_seq;
      frame.timestamp = now_ns - 64'd50_000;
      submit_raw(0, frame, ExpRejected, RsnTimeBackwards);
      drain();
      frame.timestamp = now_ns + 64'd2_000_000;
      submit_raw(0, frame, ExpRejected, RsnFutureTimestamp);
      drain();

      // A frame stamped all ones must not hold up the other port
      frame.timestamp = '1;
      submit_raw(0, frame, ExpRejected, RsnFutureTimestamp);
      submit(1, limit(0, SideSell, 40, 5));
      drain();

      // Front checks, sequenced and journaled
      submit(0, limit(0, SideBuy, 10, 5));
      submit(0, make_new_order(0, 0, cfg.NumInstruments, SideBuy, OrdLimit, TifDay, 2000, 5));
      submit(5, make_new_order(0, 0, 0, SideBuy, OrdMarket, TifIoc, 0, 5));
      submit(5, make_new_order(0, 0, 0, SideBuy, OrdIceberg, TifDay, price_at(0, 10), 10, 5));
      submit(5, make_new_order(0, 0, 0, SideBuy, OrdLimit, TifFok, price_at(0, 10), 10));
      submit(0, make_new_order(0, 0, 0, SideBuy, OrdLimit, crl_tif_e'(3), price_at(0, 10), 10));
      submit(0, make_new_order(
             0, 0, 0, SideBuy, OrdLimit, TifDay, price_at(0, 10), 10, 0, 0, crl_stp_e'(5)));
      submit(0, make_new_order(0, 0, 0, SideBuy, OrdLimit, TifDay, price_at(0, 10), 0));
      submit(0, make_new_order(0, 0, 0, SideBuy, OrdIceberg, TifDay, price_at(0, 10), 10, 0));
      submit(0, make_new_order(0, 0, 0, SideBuy, OrdLimit, TifIoc, price_at(0, 10), 10, 0, 1));
      submit(0, make_new_order(0, 0, 0, SideBuy, OrdLimit, TifDay, price_at(0, 10) + 3, 10));
      submit(0, make_new_order(0, 0, 0, SideBuy, OrdLimit, TifDay, price_at(0, 0) - 5, 10));
      submit(0, make_new_order(0, 0, 0, SideBuy, OrdLimit, TifDay, price_at(0, cfg.NumTicks), 10));
      lot_inst = on_build(1);
      if (single_instrument()) redefine(0, 10, 50, 0);
      submit(0, make_new_order(
             0, 0, lot_inst, SideBuy, OrdLimit, TifDay, price_at(lot_inst, 10), 15));
      submit(0, make_new_order(
             0, 0, lot_inst, SideBuy, OrdLimit, TifDay, price_at(lot_inst, 10), 510));
      if (single_instrument()) redefine(0, 1, 1000, 0);
      submit(6, make_new_order(0, 0, 0, SideBuy, OrdLimit, TifDay, price_at(0, 10), 200));
      drain();
      admin(make_global(0));
      drain();
      submit(0, limit(0, SideBuy, 10, 5));
      drain();
      admin(make_global(1));
      drain();

      // Trading states
      state_inst = on_build(3);
      admin(make_state(state_inst, StateHalted));
      drain();
      submit(0, limit(state_inst, SideBuy, 10, 5));
      drain();
      admin(make_state(state_inst, StateClosed));
      drain();
      submit(0, limit(state_inst, SideBuy, 10, 5));
      drain();
      admin(make_state(state_inst, StateContinuous));

      // Price band
      band_inst = on_build(2);
      if (single_instrument()) redefine(0, 1, 1000, 4);
      submit(1, limit(band_inst, SideBuy, mid_tick + 10, 5));
      if (single_instrument()) redefine(0, 1, 1000, 0);

      // Book checks
      book_inst = on_build(4);

      // On a single instrument the wrong-instrument cancel names one outside
      // the build, so it is rejected as a bad instrument
      other_inst = single_instrument() ? int'(cfg.NumInstruments) : 5;
      submit(1, limit(book_inst, SideSell, 20, 5));
      drain();
      submit(0, make_new_order(
             0, 0, book_inst, SideBuy, OrdLimit, TifFok, price_at(book_inst, 20), 6));
      submit(0, make_new_order(
             0, 0, book_inst, SideBuy, OrdLimit, TifDay, price_at(book_inst, 20), 5, 0, 1));
      submit(0, make_new_order(
             0, 0, book_inst, SideBuy, OrdMinQty, TifIoc, price_at(book_inst, 20), 8, 6));
      drain();
      id = need_resting(1, book_inst, 20);
      submit(0, make_cancel(0, 0, book_inst, 32'(cfg.NumOrders - 1)));
      submit(0, make_cancel(0, 0, book_inst, 32'(id)));
      submit(1, make_cancel(0, 0, other_inst, 32'(id)));
      submit(1, make_modify(0, 0, book_inst, 32'(id), price_at(book_inst, 20), 0));
      submit(1, make_cancel(0, 0, book_inst, 32'(id)));
      submit(1, make_cancel(0, 0, book_inst, 32'(id)));
      drain();
    endtask

    // -------------------------------------------------------------------------
    // Reset
    // -------------------------------------------------------------------------

    task test_reset_mid_traffic();
      logic [31:0] data;
      configure();
      backpressure(70, 20, 60, 30);
      start_traffic(400, inst_count, 4, 1);
      wait_cycles(3000);

      // The reset stops the traffic process, so it ends on its own
      apply_reset(20, 0, 1);
      wait_traffic();

      // First cycle after reset: every port offers a frame and APB is used
      read_reg("ID", data);
      if (data != DeviceId)
        tb_error($sformatf("ID reads %0h in the first cycle after reset", data));
      write_reg("MAILBOX_CTRL", 32'h1, 1);

      configure();
      random_traffic(300, inst_count);
    endtask

    task test_reset_stale_cancel();
      longint old_id;
      configure();
      submit(1, limit(3, SideBuy, 20, 5));
      drain();
      old_id = need_resting(1, 3, 20);
      apply_reset(20);
      configure();

      // The old ID names a slot that is not in use, then one owned elsewhere
      submit(1, make_cancel(0, 0, 3, 32'(old_id)));
      drain();
      submit(0, make_new_order(0, 0, 1, SideBuy, OrdLimit, TifDay, price_at(1, 20), 10));
      drain();
      submit(1, make_cancel(0, 0, 3, 32'(old_id)));
      drain();
      submit(1, make_new_order(0, 0, 1, SideSell, OrdLimit, TifDay, price_at(1, 20), 10));
    endtask

    // -------------------------------------------------------------------------
    // Determinism
    // -------------------------------------------------------------------------

    typedef struct {
      int         session;
      crl_frame_t frame;
      longint     at;
    } tb_plan_t;

    bit [263:0] run_reports[2][$];
    bit [263:0] run_feed[2][$];
    bit [127:0] run_ring[2][$];

    task determinism_run(int run, ref tb_plan_t plan[$]);
      longint unsigned base;
      apply_reset(20, 1);
      backpressure(100, 0, 100, 0);
      for (int port = 0; port < int'(cfg.NumPorts); port++) port_heartbeat_interval[port] = 0;
      configure(10_000);
      for (int port = 0; port < int'(cfg.NumPorts); port++)
        port_heartbeat_interval[port] = heartbeat_interval;
      if (run == 0) backpressure(90, 5, 90, 5);
      else backpressure(60, 40, 40, 60);
      base = TimeStart + 64'd100_000;
      while (now_ns < base - 64'd5000) @(tick);

      // Frames carry planned stamps and leave within the skew window
      foreach (plan[i]) begin
        crl_frame_t frame;
        tb_item_t   item;
        frame                    = plan[i].frame;
        frame.timestamp          = base + 64'(plan[i].at);
        frame.header.session     = 16'(plan[i].session);
        frame.header.session_seq = links[plan[i].session].next_seq;
        links[plan[i].session].next_seq++;
        while (now_ns + 64'd300 < frame.timestamp) @(tick);
        item =
            make_item(frame, ExpSequenced, RsnNone, 0, int'($urandom_range((run == 0) ? 2 : 40)));
        item.stamp = 1'b0;
        port_queue[links[plan[i].session].port].push_back(item);
      end
      drain(400_000);
      foreach (scoreboard.journal_log[i])
        if (scoreboard.journal_log[i].frame.header.flags[7])
          tb_error($sformatf(
                   "determinism: gseq %0d was late in run %0d, so the runs are not comparable",
                   scoreboard.journal_log[i].gseq,
                   run
                   ));
      run_reports[run] = scoreboard.report_log;
      run_feed[run]    = scoreboard.feed_log;
      run_ring[run]    = scoreboard.ring.log;
      scoreboard.finish();
    endtask

    task test_determinism();
      tb_plan_t plan[$];
      longint   at;
      at = 0;
      for (int i = 0; i < 300; i++) begin
        tb_plan_t entry;
        int       instrument;
        int       level;
        bit       side;
        instrument = int'(rng.below(4)) + 3;
        side = rng.chance(50);
        level = int'(mid_tick) + (side == SideBuy ? rng.range(-5, 1) : rng.range(-1, 5));
        entry.session = traffic_sessions[rng.below(traffic_sessions.size())];
        entry.frame =
            limit(instrument, side, level, rng.range(1, 20), rng.chance(20) ? TifIoc : TifDay);
        at += rng.range(20, 120);
        entry.at = at;
        plan.push_back(entry);
      end

      // Per port, stamps must not go backwards
      for (int i = 1; i < plan.size(); i++)
        if (plan[i].at < plan[i-1].at) plan[i].at = plan[i-1].at;
      determinism_run(0, plan);
      determinism_run(1, plan);

      for (int port = 0; port <= int'(cfg.NumPorts); port++) begin
        bit [263:0] first [$];
        bit [263:0] second[$];
        foreach (run_reports[0][i])
        if (run_reports[0][i][263:256] == port) first.push_back(run_reports[0][i]);
        foreach (run_reports[1][i])
        if (run_reports[1][i][263:256] == port) second.push_back(run_reports[1][i]);
        if (first != second)
          tb_error($sformatf(
                   "determinism: port %0d reports differ between runs (%0d and %0d)",
                   port,
                   first.size(),
                   second.size()
                   ));
      end
      if (run_feed[0] != run_feed[1])
        tb_error($sformatf(
                 "determinism: feed differs between runs (%0d and %0d events)",
                 run_feed[0].size(),
                 run_feed[1].size()
                 ));
      foreach (run_ring[0][i]) begin
        if (i >= run_ring[1].size() || run_ring[0][i] != run_ring[1][i]) begin
          $display("determinism: first ring difference at unit %0d: %032h against %032h", i,
                   run_ring[0][i], (i < run_ring[1].size()) ? run_ring[1][i] : '0);
          break;
        end
      end
      if (run_ring[0] != run_ring[1])
        tb_error($sformatf(
                 "determinism: journal differs between runs (%0d and %0d units)",
                 run_ring[0].size(),
                 run_ring[1].size()
                 ));
      if (run_feed[0].size() == 0) tb_error("determinism: no feed events in either run");
      $display("determinism: %0d reports, %0d feed events, %0d ring units compared",
               run_reports[0].size(), run_feed[0].size(), run_ring[0].size());
    endtask

    // -------------------------------------------------------------------------
    // Journal
    // -------------------------------------------------------------------------

    task test_journal_error_retry();
      longint unsigned retries;
      configure();
      mem_error_bursts = '{mem_bursts + 3, mem_bursts + 4, mem_bursts + 10};
      random_traffic(150, inst_count);
      drain();
      if (mem_errors_sent < 3)
        tb_error($sformatf("only %0d error responses sent", mem_errors_sent));
      read_counter("JOURNAL_RETRY", retries);
      if (retries < mem_errors_sent)
        tb_error($sformatf(
                 "journal_retry counter %0d after %0d error responses", retries, mem_errors_sent));

      // Past the retry limit the engine stops with its data held
      mem_error_always = 1'b1;
      start_traffic(40, inst_count, 4, 1);
      expect_status_bit("STATUS", 1, 1'b1, 2000);
      expect_status_bit("IRQ_STATUS", 1, 1'b1, 10);
      mem_error_always = 1'b0;
      write_reg("JOURNAL_CTRL", 32'h0000_0204);
      wait_traffic();
      drain(300_000, "outputs after retry resume");
      expect_status_bit("STATUS", 1, 1'b0, 100);
    endtask

    task test_ring_full();
      logic [31:0] write_pointer;
      longint unsigned parsed;
      configure(2000, 0, 4096);
      hold_read_pointer = 1'b1;
      start_traffic(200, inst_count, 2, 0);

      // The writer must stall once the ring holds one lap
      do begin
        parsed = scoreboard.ring.consumed_units;
        wait_cycles(2000);
      end while (scoreboard.ring.consumed_units != parsed);
      read_reg("WRITE_PTR", write_pointer);
      $display("ring full: write pointer %0h, %0d units read", write_pointer, parsed);
      hold_read_pointer = 1'b0;
      wait_traffic();
    endtask

    task test_durable_mass_cancel();
      int count;
      configure(2000, 1);
      backpressure(80, 10, 70, 150);
      count = (cfg.NumOrders < 2048) ? 400 : 1200;
      for (int i = 0; i < count; i++) begin
        while (port_queue[links[9].port].size() > 6) @(tick);
        submit(9, limit(3 + i % 4, SideBuy, i % (mid_tick - 4), 1));
      end
      drain(400_000);
      submit(9, make_mass_cancel(0, 0, AllInstruments));
      drain(400_000, "the session mass cancel");
      for (int i = 0; i < 20; i++) submit(10, limit(4, SideSell, mid_tick + 3, 1));
      drain();
      submit(10, make_mass_cancel(0, 0, 4));
    endtask

    // -------------------------------------------------------------------------
    // Output ports
    // -------------------------------------------------------------------------

    task test_slow_port();
      logic [31:0] failed;
      int unsigned earlier;
      port_timeout = 3000;
      configure();
      scoreboard.port_failed[1]         = 1'b1;
      scoreboard.disconnect_expected[1] = 1'b1;
      port_slow_interval[1]             = 400;
      for (int i = 0; i < 40; i++) submit(1 + 2 * (i % 4), limit(3 + i % 4, SideBuy, 5 + i % 8, 2));
      wait_cycles(20_000);
      read_reg("PORT_FAILED", failed);
      if (!failed[1]) tb_error($sformatf("slow port not failed: PORT_FAILED %0h", failed));
      expect_status_bit("IRQ_STATUS", 2, 1'b1, 10);

      // The other port keeps working
      earlier = port_reports[0];
      for (int i = 0; i < 20; i++) submit(0, limit(5, SideSell, mid_tick + 2, 1));
      drain(200_000);
      if (port_reports[0] < earlier + 20)
        tb_error($sformatf("port 0 gave %0d reports after port 1 failed", port_reports[0] - earlier
                 ));
    endtask

    task test_session_down_order();
      crl_frame_t frame;
      configure();
      links[8].offset = 3000;

      // Order, then session-down: the cancel must be sequenced behind the order
      submit(8, limit(0, SideBuy, 12, 7), 0);
      frame = make_header(MsgSessionDown, 8, 0);
      frame.header.session_seq = links[8].next_seq;
      port_queue[links[8].port].push_back(make_item(frame, ExpSequenced, RsnNone, 3000, 0));
      drain();
      if (find_resting(8, 0, 12) >= 0) tb_error("order of a disconnected session still rests");
      submit_reject(8, limit(0, SideBuy, 12, 7), RsnSessionDisabled);
    endtask

    // -------------------------------------------------------------------------
    // Named orders and modify
    // -------------------------------------------------------------------------

    task test_wrong_instrument_cancel();
      longint id;
      configure();
      submit(1, limit(0, SideBuy, 30, 10));
      submit(1, limit(3, SideBuy, 30, 10));
      drain();
      id = need_resting(1, 0, 30);
      submit(1, make_cancel(0, 0, 3, 32'(id)));
      submit(3, make_cancel(0, 0, 0, 32'(id)));
      drain();
      submit(0, limit(0, SideSell, 30, 10));
      submit(0, limit(3, SideSell, 30, 10));
    endtask

    task test_modify_cross();
      longint id;
      configure();
      submit(1, limit(0, SideBuy, 20, 10));
      submit(0, limit(0, SideSell, 21, 10));
      drain();
      id = need_resting(1, 0, 20);
      submit(1, make_modify(0, 0, 0, 32'(id), price_at(0, 22), 10));
      drain();

      // Partly crossing: trades, then rests at the new price
      submit(1, limit(3, SideBuy, 20, 15));
      submit(0, limit(3, SideSell, 21, 10));
      drain();
      id = need_resting(1, 3, 20);
      submit(1, make_modify(0, 0, 3, 32'(id), price_at(3, 22), 15));
      drain();
      id = need_resting(1, 3, 22);
      submit(1, make_modify(0, 0, 3, 32'(id), price_at(3, 22), 2));
      submit(1, make_modify(0, 0, 3, 32'(id), price_at(3, 22), 2));
    endtask

    task test_modify_reject_keeps_order();
      longint id;
      configure();
      submit(1, limit(2, SideBuy, mid_tick, 10));
      submit(7, limit(2, SideBuy, mid_tick, 5));
      drain();
      id = need_resting(1, 2, mid_tick);

      // Outside the band: rejected earlier any write, priority kept
      submit(1, make_modify(0, 0, 2, 32'(id), price_at(2, mid_tick + 8), 10));
      drain();
      submit(0, limit(2, SideSell, mid_tick, 3));
      drain();

      // Halted: rejected
      admin(make_state(2, StateHalted));
      drain();
      submit(1, make_modify(0, 0, 2, 32'(id), price_at(2, mid_tick - 1), 7));
      drain();
      admin(make_state(2, StateContinuous));
      drain();

      // A price change inside the band loses priority
      submit(1, make_modify(0, 0, 2, 32'(id), price_at(2, mid_tick - 1), 7));
      drain();
      submit(0, limit(2, SideSell, mid_tick - 1, 6));
    endtask

    // -------------------------------------------------------------------------
    // Fill-or-kill with self-trade prevention
    // -------------------------------------------------------------------------

    task test_fok_stp_prescan();
      configure();
      submit(0, limit(3, SideSell, 10, 60));
      submit(3, limit(3, SideSell, 11, 40));
      submit(1, limit(3, SideSell, 12, 100));
      drain();
      submit(2, make_new_order(
             0, 0, 3, SideBuy, OrdLimit, TifFok, price_at(3, 12), 100, 0, 0, StpCancelAggressor));
      submit(2, make_new_order(
             0, 0, 3, SideBuy, OrdLimit, TifFok, price_at(3, 12), 100, 0, 0, StpCancelBoth));
      submit(2, make_new_order(
             0, 0, 3, SideBuy, OrdMinQty, TifIoc, price_at(3, 12), 100, 70, 0, StpDecrement));
      drain();
      submit(2, make_new_order(
             0, 0, 3, SideBuy, OrdLimit, TifFok, price_at(3, 12), 100, 0, 0, StpCancelResting));
    endtask

    task test_fok_iceberg_own_group();
      configure();
      submit(0, make_new_order(0, 0, 3, SideSell, OrdIceberg, TifDay, price_at(3, 10), 100, 10));
      drain();
      submit(3, limit(3, SideSell, 10, 20));
      drain();
      submit(2, make_new_order(
             0, 0, 3, SideBuy, OrdLimit, TifFok, price_at(3, 10), 50, 0, 0, StpCancelAggressor));
      submit(2, make_new_order(
             0, 0, 3, SideBuy, OrdLimit, TifFok, price_at(3, 10), 50, 0, 0, StpDecrement));
      drain();
      submit(2, make_new_order(
             0, 0, 3, SideBuy, OrdLimit, TifFok, price_at(3, 10), 50, 0, 0, StpCancelResting));
    endtask

    // -------------------------------------------------------------------------
    // Order pool
    // -------------------------------------------------------------------------

    task test_pool_exhaustion();
      longint first_id;
      longint reused_id;
      configure();
      for (int i = 0; i < int'(cfg.NumOrders); i++) begin
        int session;
        session = traffic_sessions[i%traffic_sessions.size()];
        while (port_queue[links[session].port].size() > 6) @(tick);
        submit(session, limit(on_build(3 + i % 4), SideBuy, (i / 4) % (mid_tick - 4), 1), 0);
      end
      drain(600_000, "the pool to fill");
      submit(0, limit(on_build(3), SideBuy, 5, 1));
      drain();

      // A returned slot comes back with the next generation. The new order is
      // a sell above every resting buy, so it is the only order at its tick.
      first_id = need_resting(0, on_build(3), 0);
      submit(0, make_cancel(0, 0, on_build(3), 32'(first_id)));
      submit(0, limit(on_build(4), SideSell, mid_tick + 6, 2));
      drain();
      reused_id = need_resting(0, on_build(4), mid_tick + 6);
      if ((reused_id & ((1 << id_slot_w(cfg)) - 1)) != (first_id & ((1 << id_slot_w(cfg)) - 1)))
        tb_error($sformatf("pool: freed ID %0h, next order got %0h", first_id, reused_id));
      submit(0, make_cancel(0, 0, on_build(3), 32'(first_id)));
      submit(0, limit(on_build(5), SideBuy, 6, 2));
      submit(0, make_cancel(0, 0, on_build(4), 32'(reused_id)));
      drain();
    endtask

    // -------------------------------------------------------------------------
    // Corner cases of the requirements
    // -------------------------------------------------------------------------

    task test_corner_sweep_edge();
      int levels;
      configure();
      levels = (cfg.NumTicks < 32) ? cfg.NumTicks / 2 : 24;
      for (int i = 0; i < levels; i++) begin
        submit(1 + 2 * (i % 3), limit(4, SideSell, cfg.NumTicks - 1 - i, 5));
        submit(1 + 2 * (i % 3), limit(5, SideBuy, i, 5));
      end
      drain();
      submit(0, limit(4, SideBuy, cfg.NumTicks - 1, 5 * levels));
      submit(0, limit(5, SideSell, 0, 5 * levels + 7));
      drain();
      if (scoreboard.model.best_tick(
              4, SideSell
          ) >= 0 || scoreboard.model.best_tick(
              5, SideBuy
          ) >= 0)
        tb_error("sweep: far side not empty");
    endtask

    task test_corner_fok_exact();
      configure();
      submit(1, limit(5, SideSell, 20, 30));
      submit(3, make_new_order(0, 0, 5, SideSell, OrdIceberg, TifDay, price_at(5, 21), 50, 10));
      submit(1, limit(5, SideSell, 22, 20));
      drain();
      submit(0, make_new_order(0, 0, 5, SideBuy, OrdLimit, TifFok, price_at(5, 22), 101));
      drain();
      submit(0, make_new_order(0, 0, 5, SideBuy, OrdLimit, TifFok, price_at(5, 22), 100));
      drain();
      if (scoreboard.model.best_tick(5, SideSell) >= 0) tb_error("FOK: book not emptied");
    endtask

    task test_corner_stp_iceberg_sweep();
      configure();
      submit(0, limit(6, SideSell, 20, 10));
      submit(3, make_new_order(0, 0, 6, SideSell, OrdIceberg, TifDay, price_at(6, 21), 40, 10));
      submit(1, limit(6, SideSell, 22, 10));
      drain();
      submit(2, limit(6, SideBuy, 22, 60, TifDay, StpCancelResting));
      drain();
      submit(0, limit(7, SideSell, 20, 10));
      submit(3, make_new_order(0, 0, 7, SideSell, OrdIceberg, TifDay, price_at(7, 21), 40, 10));
      submit(1, limit(7, SideSell, 22, 10));
      drain();
      submit(2, limit(7, SideBuy, 22, 60, TifIoc, StpCancelBoth));
    endtask

    task test_corner_halt_between();
      int first;
      int halt;
      int second;
      int unsigned first_seq;
      int unsigned second_seq;
      configure();
      submit(1, limit(7, SideSell, 30, 10));
      drain();

      // Order, halt and order on one instrument, all in flight together
      links[0].offset = 0;
      first_seq = links[0].next_seq;
      submit(0, limit(7, SideBuy, 30, 5), 0);
      wait_cycles(2);
      admin(make_state(7, StateHalted));
      links[0].offset = 1000;
      second_seq = links[0].next_seq;
      submit(0, limit(7, SideBuy, 30, 5), 0);
      drain();
      first  = journal_gseq(0, first_seq, MsgNewOrder);
      second = journal_gseq(0, second_seq, MsgNewOrder);
      halt   = -1;
      foreach (scoreboard.journal_log[i])
        if (scoreboard.journal_log[i].frame.header.msg_type == MsgTradingState &&
          scoreboard.journal_log[i].frame.body[15:0] == 7)
          halt = int'(scoreboard.journal_log[i].gseq);
      if (!(first >= 0 && first < halt && halt < second))
        tb_error($sformatf(
                 "halt not sequenced between the orders: gseq %0d, %0d, %0d", first, halt, second));
      links[0].offset = 0;
      admin(make_state(7, StateContinuous));
    endtask

    // -------------------------------------------------------------------------
    // Measurements
    // -------------------------------------------------------------------------

    // ------------------------------------------------------------------------
    // Auction
    // ------------------------------------------------------------------------

    // Buys 100 at tick 20 and 50 at 15, sells 100 at 10 and 50 at 18: the best
    // uncross ticks are 16 and 17, inside a gap between occupied levels
    task auction_round(int instrument, int reference);
      admin(make_state(instrument, StateCall));
      drain();
      submit(1, limit(instrument, SideBuy, 20, 100));
      submit(3, limit(instrument, SideBuy, 15, 50));
      submit(0, limit(instrument, SideSell, 10, 100));
      submit(7, limit(instrument, SideSell, 18, 50));
      drain();
      write_reg("INDICATIVE", 400);
      repeat (2000) @(tick);
      write_reg("INDICATIVE", 0);
      drain();
      admin(make_ref_price(instrument, price_at(instrument, reference)));
      admin(make_state(instrument, StateContinuous));
      drain();
    endtask

    task test_auction_uncross();
      configure();
      auction_round(6, 17);
      auction_round(7, 5);
      if (scoreboard.model.best_tick(
              6, SideBuy
          ) != 15 || scoreboard.model.best_tick(
              6, SideSell
          ) != 18)
        tb_error("auction: book after the uncross is not the expected remainder");
    endtask

    // A sweep still in flight when a halt for its instrument is sequenced
    task test_halt_in_flight_state();
      configure();
      for (int i = 0; i < 20; i++) submit(1 + 2 * (i % 3), limit(6, SideSell, 10 + i, 5));
      drain();
      links[0].offset = 0;
      submit(0, limit(6, SideBuy, 29, 100), 0);
      admin(make_state(6, StateHalted));
      submit(0, limit(6, SideBuy, 29, 5), 0);
      drain();
      admin(make_state(6, StateContinuous));
      submit(0, limit(6, SideBuy, 29, 5), 0);
    endtask

    // Frames from every port back to back, measured before the port queues fill
    task test_ingress_rate();
      int frames;
      int first;
      quiet_setup();
      frames = 6 * int'(cfg.NumPorts);
      first  = accept_log.size();
      for (int i = 0; i < frames; i++)
        submit(i % int'(cfg.NumPorts) + ((cfg.NumPorts > 2) ? int'(cfg.NumPorts) : 0), limit(
               3 + i % 4, SideBuy, 2 + i % 8, 1), 0);
      drain();
      if (accept_log.size() < first + frames) begin
        tb_error("ingress rate: frames missing");
        return;
      end
      $display("MEASURED ingress_interval %0.2f",
               real'(accept_log[first+frames-1] - accept_log[first]) / real'(frames - 1));
    endtask

    task test_iceberg_sweep_rate();
      real interval;
      int fills;
      int events_before;
      quiet_setup();
      fills = 60;
      for (int i = 0; i < 6; i++)
        submit(1 + 2 * (i % 2) + 6 * (i / 4 % 2), make_new_order(
               0, 0, 3, SideSell, OrdIceberg, TifDay, price_at(3, 10 + i), 100, 10), 0);
      drain();
      events_before = feed_event_cycle.size();
      submit(0, limit(3, SideBuy, 15, 10 * fills), 0);
      drain();
      if (feed_event_cycle.size() < events_before + fills) begin
        tb_error("iceberg sweep: fills missing on the feed");
        return;
      end
      interval = real'(feed_event_cycle[events_before+fills-1] - feed_event_cycle[events_before]) /
                 real'(fills - 1);
      $display("MEASURED iceberg_sweep_cycles_per_fill %0.2f", interval);
      if (interval > FillTarget + RateTolerance)
        tb_error($sformatf("iceberg sweep: %0.2f cycles per fill, target %0.2f", interval,
                           FillTarget));
    endtask

    task quiet_setup();
      offset_max_ns  = 0;
      link_delay_max = 0;
      randomize_links();
      for (int port = 0; port < int'(cfg.NumPorts); port++) port_heartbeat_interval[port] = 0;
      backpressure(100, 0, 100, 2);
      configure(0);
    endtask

    task test_latency();
      longint unsigned worst;
      longint unsigned worst_release;
      worst = 0;
      worst_release = 0;
      quiet_setup();
      for (int i = 0; i < 5; i++) begin
        longint unsigned latency;
        longint unsigned reports;
        submit(1, limit(3, SideSell, mid_tick, 4), 0);
        drain();
        reports = port_reports[0];
        submit(0, limit(3, SideBuy, mid_tick, 4), 0);
        drain();
        if (port_reports[0] == reports) begin
          tb_error("latency: no report for the aggressor");
          continue;
        end
        latency = port_report_cycle[0] - port_accept_cycle[0];
        if (latency > worst) worst = latency;
        latency = port_report_cycle[0] - release_cycle;
        if (latency > worst_release) worst_release = latency;
      end
      $display("MEASURED latency_accept_to_report %0d", worst);
      $display("MEASURED latency_release_to_report %0d", worst_release);
      if (worst_release > LatencyTarget)
        tb_error($sformatf("latency %0d cycles from release, target %0d", worst_release,
                           LatencyTarget));
    endtask

    // With split_ports each gateway port carries its own half of the
    // instruments, so the sequencer's merge of the two ports keeps messages
    // on one instrument at least four apart in the released order.
    task measure_throughput(int instruments, string label, bit split_ports = 0);
      real             interval;
      real             target;
      int              count;
      longint unsigned first;
      int              events_before;
      quiet_setup();
      count = 400;
      events_before = feed_event_cycle.size();
      for (int i = 0; i < count; i++) begin
        int session;
        bit side;
        int instrument;
        session    = traffic_sessions[i%traffic_sessions.size()];
        side       = rng.chance(50);
        instrument = (instruments == 1) ? 3 : i % instruments;
        if (split_ports) begin
          session    = i % 2;
          instrument = (i % 2) * (instruments / 2) + (i / 2) % (instruments / 2);
        end
        submit(session, limit(
               instrument, side, (side == SideBuy) ? mid_tick - 3 : mid_tick + 3, lot(instrument)),
               0);
      end
      drain(200_000);
      if (feed_event_cycle.size() < events_before + count) begin
        tb_error($sformatf(
                 "%s: %0d feed events for %0d messages",
                 label,
                 feed_event_cycle.size() - events_before,
                 count
                 ));
        return;
      end
      first = feed_event_cycle[events_before+10];
      interval = real'(feed_event_cycle[events_before+count-11] - first) / real'(count - 21);
      $display("MEASURED %s %0.2f", label, interval);
      print_feed_busy(label, first, feed_event_cycle[events_before+count-11]);
      target = (instruments == 1) ? SingleInstrumentTarget : InterleavedTarget;
      if (interval > target + RateTolerance)
        tb_error($sformatf("%s: %0.2f cycles per message, target %0.2f", label, interval, target));
    endtask

    task test_sweep_rate();
      real interval;
      int fills;
      int events_before;
      quiet_setup();
      fills = 100;
      for (int i = 0; i < fills; i++) submit(1 + 2 * (i % 4), limit(3, SideSell, 10 + i / 5, 1), 0);
      drain();
      events_before = feed_event_cycle.size();
      submit(0, limit(3, SideBuy, 10 + fills / 5, fills), 0);
      drain();
      if (feed_event_cycle.size() < events_before + fills) begin
        tb_error("sweep: fills missing on the feed");
        return;
      end
      interval = real'(feed_event_cycle[events_before+fills-1] - feed_event_cycle[events_before]) /
                 real'(fills - 1);
      $display("MEASURED sweep_cycles_per_fill %0.2f", interval);
      if (interval > FillTarget + RateTolerance)
        tb_error($sformatf("sweep: %0.2f cycles per fill, target %0.2f", interval, FillTarget));
    endtask

    `include "tb_top_targets.svh"
    `include "tb_top_replay.svh"
    `include "tb_top_mailbox.svh"
    `include "tb_top_directed.svh"
    `include "tb_top_core.svh"
    `include "tb_top_rates.svh"

    // -------------------------------------------------------------------------
    // Dispatch
    // -------------------------------------------------------------------------

    task run_test(string name);
      // Random traffic, the error test and pool exhaustion adapt to fewer
      // instruments, and the mailbox type test uses instrument 0 only
      if (cfg.NumTicks >= 64 && (cfg.NumInstruments >= 8 ||
          name inside {"top_random_1inst", "top_errors", "top_pool_exhaustion",
                       "top_admin_record_types"})) begin
        case (name)
          "top_smoke":                     test_smoke();
          "top_random_1inst":              test_random(1, 600);
          "top_random_8inst":              test_random(8, 1200);
          "top_errors":                    test_errors();
          "top_reset_mid_traffic":         test_reset_mid_traffic();
          "top_reset_stale_cancel":        test_reset_stale_cancel();
          "top_determinism":               test_determinism();
          "top_journal_error_retry":       test_journal_error_retry();
          "top_ring_full":                 test_ring_full();
          "top_durable_mass_cancel":       test_durable_mass_cancel();
          "top_slow_port":                 test_slow_port();
          "top_session_down_order":        test_session_down_order();
          "top_wrong_instrument_cancel":   test_wrong_instrument_cancel();
          "top_modify_cross":              test_modify_cross();
          "top_modify_reject_keeps_order": test_modify_reject_keeps_order();
          "top_fok_stp_prescan":           test_fok_stp_prescan();
          "top_fok_iceberg_own_group":     test_fok_iceberg_own_group();
          "top_pool_exhaustion":           test_pool_exhaustion();
          "top_sweep_window_edge":         test_corner_sweep_edge();
          "top_fok_exact_iceberg":         test_corner_fok_exact();
          "top_stp_iceberg_sweep":         test_corner_stp_iceberg_sweep();
          "top_halt_between_messages":     test_corner_halt_between();
          "top_latency":                   test_latency();
          "top_throughput_8inst":          measure_throughput(8, "throughput_8inst");
          "top_throughput_8inst_split":    measure_throughput(8, "throughput_8inst_split", 1);
          "top_throughput_1inst":          measure_throughput(1, "throughput_1inst");
          "top_sweep_rate":                test_sweep_rate();
          "top_iceberg_sweep_rate":        test_iceberg_sweep_rate();
          "top_auction_uncross":           test_auction_uncross();
          "top_halt_in_flight_state":      test_halt_in_flight_state();
          "top_ingress_rate":              test_ingress_rate();
          "top_random_16inst":             test_random(16, 1200);
          "top_mass_cancel_session_rate":  test_mass_cancel_rate(1);
          "top_mass_cancel_inst_rate":     test_mass_cancel_rate(0);
          "top_mass_cancel_one_inst_rate": test_mass_cancel_one_inst_rate();
          "top_review_rules":              test_review_rules();
          "top_auction_rate":              test_auction_rate();
          "top_review_p1":                 test_review_p1();
          "top_review_p2":                 test_review_p2();
          "top_review_p3":                 test_review_p3();
          "top_review_p4":                 test_review_p4();
          "top_replay":                    test_replay(0);
          "top_replay_outputs":            test_replay(1);
          "top_replay_divergence":         test_replay_divergence();
          "top_replay_read_error":         test_replay_read_error();
          "top_replay_session_down":       test_replay_session_down();
          "top_replay_reset_midway":       test_replay_reset_midway();
          "top_lean_unsupported":          test_lean_unsupported();
          "top_counters":                  test_counters();
          "top_equal_timestamps":          test_equal_timestamps();
          "top_seq_blocked_head":          test_seq_blocked_head();
          "top_seq_raised_disconnect":     test_seq_raised_disconnect();
          "top_seq_watermark_equal":       test_seq_watermark_equal();
          "top_reset_port_kinds":          test_reset_port_kinds();
          "top_uncross_empty_tick":        test_uncross_empty_tick();
          "top_uncross_iceberg_refill":    test_uncross_iceberg_refill();
          "top_level_over_2e32":           test_level_over_2e32();
          "top_uncross_behind_sweep":      test_uncross_behind_sweep();
          "top_uncross_four_sums":         test_uncross_four_sums();
          "top_mass_cancel_icebergs_rate": test_mass_cancel_icebergs_rate();
          "top_auction_rate_check":        test_auction_rate_check();
          "top_random_auction_8inst":      test_random_auction(1200);
          "top_call_band":                 test_call_band();
          "top_indicative_late_retire":    test_indicative_late_retire();
          "top_scan_slot_use":             test_scan_slot_use();
          "top_market_band_edge":          test_market_band_edge();
          "top_fok_short_iceberg":         test_fok_short_iceberg();
          "top_stp_iceberg_modes":         test_stp_iceberg_modes();
          "top_sweep_sparse_edge":         test_sweep_sparse_edge();
          "top_halt_between_busy":         test_halt_between_busy();
          "top_pool_in_flight":            test_pool_in_flight();
          "top_admin_record_types":        test_admin_record_types();
          default:                         $fatal(1, "unknown test %s", name);
        endcase
      end else begin
        $fatal(1, "test %s needs at least 8 instruments and 64 ticks", name);
      end
    endtask

    // -------------------------------------------------------------------------
    // Main
    // -------------------------------------------------------------------------

    task run(string name, int unsigned test_seed);
      seed               = test_seed;
      rng                = new(seed);
      skew_ns            = 2000;
      offset_max_ns      = 400;
      link_delay_max     = 40;
      heartbeat_interval = 40;
      port_timeout       = 1_000_000;
      build_tables();
      randomize_links();
      for (int port = 0; port < int'(cfg.NumPorts); port++) begin
        port_heartbeat_interval[port] = heartbeat_interval;
        port_heartbeat_offset[port]   = 0;
        port_slow_interval[port]      = 0;
      end
      backpressure(80, 10, 70, 20);
      fork
        host_pointer_loop();
      join_none
      apply_reset();
      run_test(name);
      drain(200_000, "the end of the test");
      scoreboard.finish();
    endtask

  endclass

endpackage
