// ============================================================================
// crl_control_regs.sv
// APB4 register file, counters and interrupts
// ============================================================================

module crl_control_regs #(
    parameter crl_pkg::crl_cfg_t Cfg       = crl_pkg::CfgDefault,
    parameter type               apb_req_t = crl_pkg::crl_apb_req_t,
    parameter type               apb_rsp_t = crl_pkg::crl_apb_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,

    /* verilator lint_off UNUSEDSIGNAL */  // pprot is accepted and ignored
    input  apb_req_t apb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t apb_rsp_o,

    output crl_pkg::crl_settings_t settings_o,

    // Admin mailbox
    output logic                mailbox_valid_o,
    input  logic                mailbox_ready_i,
    output crl_pkg::crl_frame_t mailbox_frame_o,

    // Cancel-on-disconnect request
    output logic                         cod_valid_o,
    input  logic                         cod_ready_i,
    output logic [crl_pkg::SessionW-1:0] cod_session_o,

    // Status
    input  logic                 [Cfg.NumPorts-1:0] port_failed_i,
    output logic                 [Cfg.NumPorts-1:0] port_fail_clear_o,
    input  logic                 [            31:0] write_ptr_i,
    input  logic                 [            31:0] commit_ptr_i,
    input  logic                                    journal_stopped_i,
    input  logic                                    replay_active_i,
    input  logic                                    replay_divergence_i,
    input  logic                 [            63:0] replay_seq_i,
    input  crl_pkg::crl_events_t                    events_i,

    output logic irq_o
);

  import crl_pkg::*;

  // --------------------------------------------------------------------------
  // Register layout
  // --------------------------------------------------------------------------

  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned NumGlobal = 14;
  localparam int unsigned NumReasons = 8;
  localparam int unsigned ReasonFirst = NumGlobal;
  localparam int unsigned PortFirst = NumGlobal + NumReasons;
  localparam int unsigned NumCounters = PortFirst + 2 * NumPorts;
  localparam int unsigned MailboxWords = FrameW / 32;
  localparam int unsigned CounterIndexW = $clog2(NumCounters);
  localparam logic [15:0] MailboxEnd = RegMailboxData + 16'(4 * MailboxWords);
  localparam logic [15:0] GlobalEnd = RegCounterBase + 16'(8 * NumGlobal);
  localparam logic [15:0] ReasonEnd = RegReasonBase + 16'(8 * NumReasons);
  localparam logic [15:0] PortCountEnd = RegPortCountBase + 16'(16 * NumPorts);

  localparam logic [13:0] SkewMax = 14'd10000;
  localparam logic [31:0] FutureReset = 32'd1_000_000;
  localparam logic [31:0] TimeoutReset = 32'd65_536;
  localparam logic [31:0] RingSizeReset = 32'd65_536;
  localparam logic [7:0] RetryReset = 8'd4;

  // Status bits
  localparam int unsigned StInitDone = 0;
  localparam int unsigned StJrnStopped = 1;
  localparam int unsigned StReplayActive = 2;
  localparam int unsigned StDiverged = 3;
  localparam int unsigned StMailboxFull = 4;
  localparam int unsigned StReplayRunning = 5;

  // Interrupt bits, in the order of crl_irq_t
  localparam int unsigned IrqInitDone = 0;
  localparam int unsigned IrqJrnStopped = 1;
  localparam int unsigned IrqPortFailed = 2;
  localparam int unsigned IrqDivergence = 3;
  localparam int unsigned NumIrq = 4;

  // Journal and replay control bits
  localparam int unsigned JrnDurable = 8;
  localparam int unsigned JrnResume = 9;
  localparam int unsigned RplMode = 0;
  localparam int unsigned RplOutputs = 1;
  localparam int unsigned RplStart = 2;
  localparam int unsigned MbxDoorbell = 0;
  localparam int unsigned MbxFull = 1;

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] value,
                                        logic [3:0] strobe);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = strobe[lane] ? value[8*lane+:8] : old_value[8*lane+:8];
    end
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Access decode
  // --------------------------------------------------------------------------

  // Every transfer completes in its access phase. Read data, the address
  // decode for pslverr and the counter words are registered in the cycle
  // before, from the address of the setup phase, so the read path does not
  // run from paddr through the register mux to prdata in one cycle. Writes
  // decode paddr in the access phase, except the doorbell and the
  // cancel-on-disconnect request, which can raise pslverr and so take their
  // select lines from the setup phase too.
  logic        alive_q;
  logic        access;
  logic        write;
  logic [15:0] address;
  logic [31:0] wdata;
  logic [ 3:0] strobe;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign access  = apb_req_i.psel & apb_req_i.penable & alive_q;
  assign write   = access & apb_req_i.pwrite;
  assign address = apb_req_i.paddr;
  assign wdata   = apb_req_i.pwdata;
  assign strobe  = apb_req_i.pstrb;

  logic                     in_mailbox;
  logic                     in_global;
  logic                     in_reasons;
  logic                     in_port_counts;
  logic                     in_counters;
  logic [              2:0] mailbox_index;
  logic [CounterIndexW-1:0] counter_index;
  logic                     counter_high;

  assign in_mailbox     = (address >= RegMailboxData) && (address < MailboxEnd) &&
                          (address[1:0] == 2'b00);
  assign in_global      = (address >= RegCounterBase) && (address < GlobalEnd) &&
                          (address[1:0] == 2'b00);
  assign in_reasons     = (address >= RegReasonBase) && (address < ReasonEnd) &&
                          (address[1:0] == 2'b00);
  assign in_port_counts = (address >= RegPortCountBase) && (address < PortCountEnd) &&
                          (address[1:0] == 2'b00);
  assign in_counters = in_global | in_reasons | in_port_counts;
  assign mailbox_index = address[4:2];
  assign counter_high = address[2];

  // The three counter blocks start on boundaries of their own size
  always_comb begin
    if (in_reasons) begin
      counter_index = CounterIndexW'(ReasonFirst) + CounterIndexW'(address[5:3]);
    end else if (in_port_counts) begin
      counter_index = CounterIndexW'(PortFirst) + CounterIndexW'(address[9:3]);
    end else begin
      counter_index = CounterIndexW'(address[7:3]);
    end
  end

  // Select lines of the plain registers
  logic sel_id, sel_status, sel_irq_status, sel_irq_enable, sel_skew, sel_future, sel_idle;
  logic sel_timeout, sel_ring_low, sel_ring_high, sel_ring_size, sel_host_read, sel_write_ptr;
  logic sel_commit_ptr, sel_journal, sel_replay, sel_replay_begin, sel_replay_end;
  logic sel_indicative, sel_port_failed, sel_cod, sel_seq_low, sel_seq_high;
  logic sel_mailbox_ctrl;

  assign sel_id           = (address == RegId);
  assign sel_status       = (address == RegStatus);
  assign sel_irq_status   = (address == RegIrqStatus);
  assign sel_irq_enable   = (address == RegIrqEnable);
  assign sel_skew         = (address == RegSkew);
  assign sel_future       = (address == RegFutureBound);
  assign sel_idle         = (address == RegIdleBound);
  assign sel_timeout      = (address == RegPortTimeout);
  assign sel_ring_low     = (address == RegRingBaseLow);
  assign sel_ring_high    = (address == RegRingBaseHigh);
  assign sel_ring_size    = (address == RegRingSize);
  assign sel_host_read    = (address == RegHostReadPtr);
  assign sel_write_ptr    = (address == RegWritePtr);
  assign sel_commit_ptr   = (address == RegCommitPtr);
  assign sel_journal      = (address == RegJournalCtrl);
  assign sel_replay       = (address == RegReplayCtrl);
  assign sel_replay_begin = (address == RegReplayBegin);
  assign sel_replay_end   = (address == RegReplayEnd);
  assign sel_indicative   = (address == RegIndicative);
  assign sel_port_failed  = (address == RegPortFailed);
  assign sel_cod          = (address == RegCodRequest);
  assign sel_seq_low      = (address == RegReplaySeqLow);
  assign sel_seq_high     = (address == RegReplaySeqHigh);
  assign sel_mailbox_ctrl = (address == RegMailboxCtrl);

  logic mapped;
  logic read_only;

  assign mapped    = sel_id | sel_status | sel_irq_status | sel_irq_enable | sel_skew |
                     sel_future | sel_idle | sel_timeout | sel_ring_low | sel_ring_high |
                     sel_ring_size | sel_host_read | sel_write_ptr | sel_commit_ptr |
                     sel_journal | sel_replay | sel_replay_begin | sel_replay_end |
                     sel_indicative | sel_port_failed | sel_cod | sel_seq_low |
                     sel_seq_high | sel_mailbox_ctrl | in_mailbox | in_counters;
  assign read_only = sel_id | sel_status | sel_write_ptr | sel_commit_ptr | sel_seq_low |
                     sel_seq_high | in_counters;

  // --------------------------------------------------------------------------
  // Settings registers
  // --------------------------------------------------------------------------

  logic [        13:0] skew_q;
  logic [        31:0] future_q;
  logic [        31:0] idle_q;
  logic [        31:0] timeout_q;
  logic [        63:0] ring_base_q;
  logic [        31:0] ring_size_q;
  logic [        31:0] host_read_q;
  logic [         7:0] retry_limit_q;
  logic                durable_q;
  logic                retry_resume_q;
  logic                replay_mode_q;
  logic                replay_outputs_q;
  logic                replay_start_q;
  logic [        31:0] replay_begin_q;
  logic [        31:0] replay_end_q;
  logic [        31:0] indicative_q;
  logic [  NumIrq-1:0] irq_enable_q;
  logic [NumPorts-1:0] fail_clear_q;
  logic [        31:0] skew_written;
  logic [        31:0] journal_written;
  logic [        31:0] replay_written;

  assign skew_written    = merge(32'(skew_q), wdata, strobe);
  assign journal_written = merge({23'd0, durable_q, retry_limit_q}, wdata, strobe);
  assign replay_written  = merge({30'd0, replay_outputs_q, replay_mode_q}, wdata, strobe);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skew_q           <= '0;
      future_q         <= FutureReset;
      idle_q           <= '0;
      timeout_q        <= TimeoutReset;
      ring_base_q      <= '0;
      ring_size_q      <= RingSizeReset;
      host_read_q      <= '0;
      retry_limit_q    <= RetryReset;
      durable_q        <= 1'b0;
      retry_resume_q   <= 1'b0;
      replay_mode_q    <= 1'b0;
      replay_outputs_q <= 1'b0;
      replay_start_q   <= 1'b0;
      replay_begin_q   <= '0;
      replay_end_q     <= '0;
      indicative_q     <= '0;
      irq_enable_q     <= '0;
      fail_clear_q     <= '0;
    end else begin
      retry_resume_q <= 1'b0;
      replay_start_q <= 1'b0;
      fail_clear_q   <= '0;
      if (write) begin
        if (sel_skew) begin
          skew_q <= (skew_written > 32'(SkewMax)) ? SkewMax : skew_written[13:0];
        end
        if (sel_future) future_q <= merge(future_q, wdata, strobe);
        if (sel_idle) idle_q <= merge(idle_q, wdata, strobe);
        if (sel_timeout) timeout_q <= merge(timeout_q, wdata, strobe);
        if (sel_ring_low) ring_base_q[31:0] <= merge(ring_base_q[31:0], wdata, strobe);
        if (sel_ring_high) ring_base_q[63:32] <= merge(ring_base_q[63:32], wdata, strobe);
        if (sel_ring_size) ring_size_q <= merge(ring_size_q, wdata, strobe);
        if (sel_host_read) host_read_q <= merge(host_read_q, wdata, strobe);
        if (sel_journal) begin
          retry_limit_q  <= journal_written[7:0];
          durable_q      <= journal_written[JrnDurable];
          retry_resume_q <= strobe[1] & wdata[JrnResume];
        end
        if (sel_replay) begin
          replay_mode_q    <= replay_written[RplMode];
          replay_outputs_q <= replay_written[RplOutputs];
          replay_start_q   <= strobe[0] & wdata[RplStart];
        end
        if (sel_replay_begin) replay_begin_q <= merge(replay_begin_q, wdata, strobe);
        if (sel_replay_end) replay_end_q <= merge(replay_end_q, wdata, strobe);
        if (sel_indicative) indicative_q <= merge(indicative_q, wdata, strobe);
        if (sel_irq_enable) irq_enable_q <= NumIrq'(merge(32'(irq_enable_q), wdata, strobe));
        if (sel_port_failed) begin
          fail_clear_q <= NumPorts'(merge('0, wdata, strobe));
        end
      end
    end
  end

  assign port_fail_clear_o = fail_clear_q;

  always_comb begin
    settings_o                     = '0;
    settings_o.skew_ns             = skew_q;
    settings_o.future_bound_ns     = future_q;
    settings_o.idle_bound_ns       = idle_q;
    settings_o.ring_base           = ring_base_q;
    settings_o.ring_size           = ring_size_q;
    settings_o.host_read_ptr       = host_read_q;
    settings_o.retry_limit         = retry_limit_q;
    settings_o.retry_resume        = retry_resume_q;
    settings_o.durable             = durable_q;
    settings_o.replay_mode         = replay_mode_q;
    settings_o.replay_outputs      = replay_outputs_q;
    settings_o.replay_start        = replay_start_q;
    settings_o.replay_begin        = replay_begin_q;
    settings_o.replay_end          = replay_end_q;
    settings_o.port_timeout        = timeout_q;
    settings_o.indicative_interval = Cfg.EnAuction ? indicative_q : '0;
  end

  // --------------------------------------------------------------------------
  // Interrupts
  // --------------------------------------------------------------------------

  logic                ready_seen_q;
  logic [NumPorts-1:0] failed_seen_q;
  logic                stopped_seen_q;
  logic                diverged_seen_q;
  logic                diverged_q;
  logic [  NumIrq-1:0] irq_status_q;
  logic [  NumIrq-1:0] irq_set;
  logic [  NumIrq-1:0] irq_clear;

  always_comb begin
    irq_set                = '0;
    irq_set[IrqInitDone]   = ready_i & !ready_seen_q;
    irq_set[IrqPortFailed] = |(port_failed_i & ~failed_seen_q);
    irq_set[IrqJrnStopped] = journal_stopped_i & !stopped_seen_q;
    irq_set[IrqDivergence] = replay_divergence_i & !diverged_seen_q;
  end

  assign irq_clear = (write && sel_irq_status && strobe[0]) ? wdata[NumIrq-1:0] : '0;

  // A hardware set and a write-one-to-clear in the same cycle leave the bit set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_seen_q    <= 1'b0;
      failed_seen_q   <= '0;
      stopped_seen_q  <= 1'b0;
      diverged_seen_q <= 1'b0;
      diverged_q      <= 1'b0;
      irq_status_q    <= '0;
    end else begin
      ready_seen_q    <= ready_i;
      failed_seen_q   <= port_failed_i;
      stopped_seen_q  <= journal_stopped_i;
      diverged_seen_q <= replay_divergence_i;
      irq_status_q    <= (irq_status_q & ~irq_clear) | irq_set;
      if (replay_divergence_i) begin
        diverged_q <= 1'b1;
      end else if (replay_start_q) begin
        diverged_q <= 1'b0;
      end
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------

  // Events are decoded into one bit per counter and registered first, so the
  // counters see a plain increment. Each counter carries into its high word
  // one cycle late, which keeps the add at 32 bits, and reads add the pending
  // carry back in.
  logic [NumCounters-1:0]       event_bits;
  logic [NumCounters-1:0]       event_bits_q;
  logic [NumCounters-1:0][31:0] count_low_q;
  logic [NumCounters-1:0][31:0] count_high_q;
  logic [NumCounters-1:0]       carry_q;

  always_comb begin
    event_bits     = '0;
    event_bits[0]  = events_i.ingress_accept;
    event_bits[1]  = events_i.ingress_reject;
    event_bits[2]  = events_i.ingress_duplicate;
    event_bits[3]  = events_i.ingress_throttled;
    event_bits[4]  = events_i.heartbeat;
    event_bits[5]  = events_i.late_frame;
    event_bits[6]  = events_i.release_msg;
    event_bits[7]  = events_i.front_reject;
    event_bits[8]  = events_i.fill;
    event_bits[9]  = events_i.retire_msg;
    event_bits[10] = events_i.report_drop;
    event_bits[11] = events_i.feed_event;
    event_bits[12] = events_i.journal_retry;
    event_bits[13] = events_i.replay_mismatch;
    for (int reason = 1; reason <= NumReasons; reason++) begin
      event_bits[ReasonFirst+reason-1] = events_i.ingress_reject &
                                         (events_i.ingress_reason == 8'(reason));
    end
    for (int port = 0; port < NumPorts; port++) begin
      event_bits[PortFirst+2*port]   = events_i.ingress_accept &
                                       (events_i.ingress_port == PortW'(port));
      event_bits[PortFirst+2*port+1] = events_i.ingress_reject &
                                       (events_i.ingress_port == PortW'(port));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_bits_q <= '0;
    end else begin
      event_bits_q <= event_bits;
    end
  end

  for (genvar counter = 0; counter < NumCounters; counter++) begin : gen_counter
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_low_q[counter]  <= '0;
        count_high_q[counter] <= '0;
        carry_q[counter]      <= 1'b0;
      end else begin
        count_low_q[counter]  <= count_low_q[counter] + 32'(event_bits_q[counter]);
        carry_q[counter]      <= event_bits_q[counter] & (count_low_q[counter] == '1);
        count_high_q[counter] <= count_high_q[counter] + 32'(carry_q[counter]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Mailbox and cancel-on-disconnect request
  // --------------------------------------------------------------------------

  logic       [MailboxWords-1:0][31:0] mailbox_data_q;
  logic                                mailbox_full_q;
  crl_frame_t                          mailbox_frame_q;
  logic                                sel_mailbox_ctrl_q;
  logic                                sel_cod_q;
  logic                                doorbell;
  logic                                doorbell_refused;
  logic                                cod_write;
  logic                                cod_refused;
  logic                                cod_valid_q;
  logic       [    SessionW-1:0]       cod_session_q;

  // A type byte with bit 7 set is refused, because the journal reads every
  // record that starts with such a byte as a result or a header record.
  assign doorbell         = write & sel_mailbox_ctrl_q & strobe[0] & wdata[MbxDoorbell];
  assign doorbell_refused = mailbox_full_q | !ready_i | (mailbox_data_q[0][7:0] >= JrnResultTag);
  assign cod_write        = write & sel_cod_q;
  assign cod_refused      = cod_valid_q | !ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mailbox_full_q <= 1'b0;
      cod_valid_q    <= 1'b0;
      cod_session_q  <= '0;
    end else begin
      if (doorbell && !doorbell_refused) begin
        mailbox_full_q <= 1'b1;
      end else if (mailbox_ready_i) begin
        mailbox_full_q <= 1'b0;
      end
      if (cod_write && !cod_refused) begin
        cod_valid_q   <= 1'b1;
        cod_session_q <= SessionW'(merge('0, wdata, strobe));
      end else if (cod_ready_i) begin
        cod_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mailbox_data_q <= '0;
    end else if (write && in_mailbox) begin
      mailbox_data_q[mailbox_index] <= merge(mailbox_data_q[mailbox_index], wdata, strobe);
    end
  end

  always_ff @(posedge clk_i) begin
    if (doorbell && !doorbell_refused) begin
      mailbox_frame_q <= crl_frame_t'(mailbox_data_q);
    end
  end

  assign mailbox_valid_o = mailbox_full_q;
  assign mailbox_frame_o = mailbox_frame_q;
  assign cod_valid_o     = cod_valid_q;
  assign cod_session_o   = cod_session_q;

  // --------------------------------------------------------------------------
  // Read data and response
  // --------------------------------------------------------------------------

  // Counter snapshot
  logic [             31:0] snapshot_q;
  logic [CounterIndexW-1:0] snapshot_index_q;
  logic                     snapshot_valid_q;
  logic                     low_read;
  logic [             31:0] read_high_q;
  logic                     read_high_carry_q;

  assign low_read = access & !apb_req_i.pwrite & in_counters & !counter_high;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snapshot_q       <= '0;
      snapshot_index_q <= '0;
      snapshot_valid_q <= 1'b0;
    end else if (low_read) begin
      snapshot_q       <= read_high_q + 32'(read_high_carry_q);
      snapshot_index_q <= counter_index;
      snapshot_valid_q <= 1'b1;
    end
  end

  logic [31:0] status;
  logic [31:0] rdata;
  logic        snapshot_hit;

  always_comb begin
    status                  = '0;
    status[StInitDone]      = ready_i;
    status[StJrnStopped]    = journal_stopped_i;
    status[StReplayActive]  = replay_mode_q;
    status[StDiverged]      = diverged_q;
    status[StMailboxFull]   = mailbox_full_q;
    status[StReplayRunning] = replay_active_i;
  end

  assign snapshot_hit = snapshot_valid_q && (snapshot_index_q == counter_index);

  // The high word of a counter leaves out the pending carry here; it is added
  // from the registered copy in the access phase.
  always_comb begin
    rdata = '0;
    unique case (1'b1)
      sel_id:           rdata = DeviceId;
      sel_status:       rdata = status;
      sel_irq_status:   rdata = 32'(irq_status_q);
      sel_irq_enable:   rdata = 32'(irq_enable_q);
      sel_skew:         rdata = 32'(skew_q);
      sel_future:       rdata = future_q;
      sel_idle:         rdata = idle_q;
      sel_timeout:      rdata = timeout_q;
      sel_ring_low:     rdata = ring_base_q[31:0];
      sel_ring_high:    rdata = ring_base_q[63:32];
      sel_ring_size:    rdata = ring_size_q;
      sel_host_read:    rdata = host_read_q;
      sel_write_ptr:    rdata = write_ptr_i;
      sel_commit_ptr:   rdata = commit_ptr_i;
      sel_journal:      rdata = {23'd0, durable_q, retry_limit_q};
      sel_replay:       rdata = {30'd0, replay_outputs_q, replay_mode_q};
      sel_replay_begin: rdata = replay_begin_q;
      sel_replay_end:   rdata = replay_end_q;
      sel_indicative:   rdata = Cfg.EnAuction ? indicative_q : '0;
      sel_port_failed:  rdata = 32'(port_failed_i);
      sel_seq_low:      rdata = replay_seq_i[31:0];
      sel_seq_high:     rdata = replay_seq_i[63:32];
      sel_mailbox_ctrl: rdata = 32'(mailbox_full_q) << MbxFull;
      in_mailbox:       rdata = mailbox_data_q[mailbox_index];
      in_counters: begin
        if (!counter_high) begin
          rdata = count_low_q[counter_index];
        end else if (snapshot_hit) begin
          rdata = snapshot_q;
        end else begin
          rdata = count_high_q[counter_index];
        end
      end
      default:          rdata = '0;
    endcase
  end

  logic [31:0] read_data_q;
  logic        read_carry_q;
  logic        read_mapped_q;
  logic        read_only_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_data_q        <= '0;
      read_carry_q       <= 1'b0;
      read_high_q        <= '0;
      read_high_carry_q  <= 1'b0;
      read_mapped_q      <= 1'b0;
      read_only_q        <= 1'b0;
      sel_mailbox_ctrl_q <= 1'b0;
      sel_cod_q          <= 1'b0;
    end else if (apb_req_i.psel) begin
      read_data_q        <= rdata;
      read_carry_q       <= in_counters & counter_high & !snapshot_hit & carry_q[counter_index];
      read_high_q        <= count_high_q[counter_index];
      read_high_carry_q  <= carry_q[counter_index];
      read_mapped_q      <= mapped;
      read_only_q        <= read_only;
      sel_mailbox_ctrl_q <= sel_mailbox_ctrl;
      sel_cod_q          <= sel_cod;
    end
  end

  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = alive_q;
    apb_rsp_o.prdata = (access && !apb_req_i.pwrite) ? read_data_q + 32'(read_carry_q) : '0;
    apb_rsp_o.pslverr = access & (!read_mapped_q | (apb_req_i.pwrite & read_only_q) |
                                  (doorbell & doorbell_refused) | (cod_write & cod_refused));
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_mailbox_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mailbox_valid_o && !mailbox_ready_i |=> mailbox_valid_o && $stable(
      mailbox_frame_o
  ));

  a_mailbox_type :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mailbox_valid_o |-> mailbox_frame_o.header.msg_type < JrnResultTag);

  a_cod_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cod_valid_o && !cod_ready_i |=> cod_valid_o && $stable(
      cod_session_o
  ));

  a_skew_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skew_q <= SkewMax);

  a_one_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {
        sel_id,
        sel_status,
        sel_irq_status,
        sel_irq_enable,
        sel_skew,
        sel_future,
        sel_idle,
        sel_timeout,
        sel_ring_low,
        sel_ring_high,
        sel_ring_size,
        sel_host_read,
        sel_write_ptr,
        sel_commit_ptr,
        sel_journal,
        sel_replay,
        sel_replay_begin,
        sel_replay_end,
        sel_indicative,
        sel_port_failed,
        sel_cod,
        sel_seq_low,
        sel_seq_high,
        sel_mailbox_ctrl,
        in_mailbox,
        in_global,
        in_reasons,
        in_port_counts
      }
  ));
`endif

endmodule
