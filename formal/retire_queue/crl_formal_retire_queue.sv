// ============================================================================
// crl_formal_retire_queue.sv
// Proof wrapper for the ingress retire queue depth
// ============================================================================

module crl_formal_retire_queue #(
    parameter int unsigned MaxInFlight = 4,
    parameter crl_pkg::crl_cfg_t Cfg = '{
        NumPorts: 2,
        NumSessions: 16,
        NumInstruments: 2,
        NumTicks: 64,
        NumOrders: 1024,
        MaxInFlight: MaxInFlight,
        EnAuction: 1'b1,
        EnIceberg: 1'b1,
        EnStp: 1'b1,
        EnPriceBand: 1'b1
    },
    // Fewest cycles between two loads of the replay message register
    parameter int unsigned LoadGap = 2,
    // Cycles a release spends in the front stand-in. Its first beat can be
    // loaded 13 cycles after the release, where the front pipeline needs 14.
    parameter int unsigned FrontCycles = 12,
    // Bound proved on the queue count, and whether the span bounds are
    // asserted, which small windows do not need
    parameter int unsigned Bound = (MaxInFlight < 2) ? 2 : MaxInFlight,
    parameter bit          Spans = 1'b1
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                   [            63:0] time_i,
    input logic                                      ready_i,
    input crl_pkg::crl_settings_t                    settings_i,
    input crl_pkg::crl_axis_req_t [Cfg.NumPorts-1:0] rx_req_i,
    input logic                   [Cfg.NumPorts-1:0] port_ready_i,
    input logic                                      reject_ready_i,
    input logic                                      cod_valid_i,
    input logic                   [crl_pkg::SessionW-1:0] cod_session_i,
    input logic                   [   crl_pkg::PortW-1:0] cod_port_i,
    input crl_pkg::crl_retire_t                      retire_i,

    input logic parse_request_i,
    input logic release_request_i,
    input logic load_request_i,
    input logic last_i,
    input logic retire_ready_i
);

  import crl_pkg::*;

  localparam int unsigned Credits = Cfg.MaxInFlight;
  localparam int unsigned RetireDepth = (Cfg.MaxInFlight < 2) ? 2 : Cfg.MaxInFlight;
  localparam int unsigned CountBits = $clog2(Credits + 1);
  localparam int unsigned GapBits = $clog2(LoadGap + 1);

  // --------------------------------------------------------------------------
  // Replay reader stand-in
  // --------------------------------------------------------------------------

  // The reader parses one message into a one-entry register, which needs
  // two ring units, so loads are at least LoadGap cycles apart whatever the
  // ring holds. Live operation pushes only definitions, which the risk stage
  // admits one at a time, and is not modeled here.
  logic                 message_valid_q;
  logic [  GapBits-1:0] since_load_q;
  logic                 parse;
  logic                 release_take;
  logic                 init_done;

  // --------------------------------------------------------------------------
  // Reorder buffer and retire register stand-in
  // --------------------------------------------------------------------------

  // Messages retire in release order, each as one or more beats, and may
  // stall at any beat. A credit comes back as the last beat is taken, a
  // cycle earlier than in the sequencer. Every first beat may be pushed.
  logic [FrontCycles-1:0] front_q;
  logic [  CountBits-1:0] in_flight_q;
  logic [  CountBits-1:0] waiting_q;
  logic                   within_q;
  logic                   out_valid_q;
  logic                   out_first_q;
  logic                   out_last_q;
  logic                   load;
  logic                   done;

  assign done         = out_valid_q & retire_ready_i & out_last_q;
  assign release_take = release_request_i & message_valid_q & init_done &
                        (32'(in_flight_q) < Credits);
  assign parse        = parse_request_i & (!message_valid_q || release_take) &
                        (32'(since_load_q) >= LoadGap);
  assign load         = load_request_i & (!out_valid_q || retire_ready_i) &
                        (within_q || waiting_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      message_valid_q <= 1'b0;
      since_load_q    <= GapBits'(LoadGap);
      front_q         <= '0;
      in_flight_q     <= '0;
      waiting_q       <= '0;
      within_q        <= 1'b0;
      out_valid_q     <= 1'b0;
      out_first_q     <= 1'b0;
      out_last_q      <= 1'b0;
    end else begin
      if (parse) begin
        message_valid_q <= 1'b1;
        since_load_q    <= GapBits'(1);
      end else begin
        if (release_take) message_valid_q <= 1'b0;
        if (32'(since_load_q) < LoadGap) since_load_q <= since_load_q + 1'b1;
      end

      front_q     <= {front_q[FrontCycles-2:0], release_take};
      in_flight_q <= in_flight_q + CountBits'(release_take) - CountBits'(done);
      waiting_q   <= waiting_q + CountBits'(front_q[FrontCycles-1]) -
                     CountBits'(load && !within_q);

      if (load) begin
        out_valid_q <= 1'b1;
        out_first_q <= !within_q;
        out_last_q  <= last_i;
        within_q    <= !last_i;
      end else if (retire_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Ingress
  // --------------------------------------------------------------------------

  crl_retire_t retire;

  always_comb begin
    retire       = retire_i;
    retire.first = out_first_q;
    retire.last  = out_last_q;
  end

  crl_ingress #(
      .Cfg(Cfg)
  ) u_ingress (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .time_i        (time_i),
      .ready_i       (ready_i),
      .init_done_o   (init_done),
      .settings_i    (settings_i),
      .rx_req_i      (rx_req_i),
      .rx_rsp_o      (),
      .port_valid_o  (),
      .port_ready_i  (port_ready_i),
      .port_entry_o  (),
      .reject_valid_o(),
      .reject_ready_i(reject_ready_i),
      .reject_o      (),
      .cod_valid_i   (cod_valid_i),
      .cod_ready_o   (),
      .cod_session_i (cod_session_i),
      .cod_port_i    (cod_port_i),
      .port_idle_o   (),
      .retire_valid_i(out_valid_q),
      .retire_stall_i(out_valid_q & ~retire_ready_i),
      .retire_i      (retire),
      .events_o      ()
  );

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  localparam int unsigned Horizon = FrontCycles + 2 * Credits + 8;
  localparam int unsigned SumBits = 8;

  typedef logic [SumBits-1:0] sum_t;

  logic [$clog2(RetireDepth+1)-1:0] queue_count;
  logic                             queue_push;
  logic                             queue_room;
  logic                             slot_now;

  assign queue_count = u_ingress.retire_count;
  assign queue_push  = u_ingress.retire_push;
  assign queue_room  = u_ingress.retire_room;
  assign slot_now    = u_ingress.issue_slot;

  // Stand-in accounting
  sum_t front_count;
  logic counts_ok;

  always_comb begin
    front_count = '0;
    for (int stage = 0; stage < FrontCycles; stage++) begin
      front_count += sum_t'(front_q[stage]);
    end
    counts_ok = sum_t'(in_flight_q) == front_count + sum_t'(waiting_q) + sum_t'(within_q) +
                                       sum_t'(out_valid_q & out_last_q) &&
                32'(in_flight_q) <= Credits && !(within_q && out_valid_q && out_last_q) &&
                (init_done || in_flight_q == '0 && !out_valid_q && queue_count == '0);
  end

  // Pushes that can still come within a span of cycles from now, counted
  // from where each message stands: a first beat offered now, a message
  // waiting for the retire register, one in the front pipeline, one in the
  // reader register, and the messages the reader can still load. The issue
  // slots of the span, except its last cycle, pop the queue. The count plus
  // the pushes of a span, less its slots, stays within Bound, and the pushes
  // alone stay below it, which covers a slot that finds the queue empty.
  logic offered;
  logic late_load;
  sum_t pushes  [1:Horizon];
  sum_t slots   [1:Horizon];
  logic span_ok [1:Horizon];

  assign offered   = out_valid_q & out_first_q & ~u_ingress.retire_offered_q;
  assign late_load = 32'(since_load_q) < LoadGap;

  always_comb begin
    for (int span = 1; span <= Horizon; span++) begin
      sum_t reachable;
      sum_t loads;
      reachable = sum_t'(offered) + ((span >= 2) ? sum_t'(waiting_q) : '0) +
                  ((span >= FrontCycles + 3) ? sum_t'(message_valid_q) : '0);
      for (int stage = 0; stage < FrontCycles; stage++) begin
        if (span >= FrontCycles - stage + 2) reachable += sum_t'(front_q[stage]);
      end
      loads = '0;
      if (span >= FrontCycles + 4 + 32'(late_load)) begin
        loads = sum_t'((span - FrontCycles - 4 - 32'(late_load)) / LoadGap + 1);
      end
      reachable += loads;
      pushes[span] = (32'(reachable) < span) ? reachable : sum_t'(span);
      slots[span]  = init_done ? sum_t'((span - 1 + 32'(slot_now)) / 2) : '0;
      span_ok[span] = 32'(queue_count) + 32'(pushes[span]) <= Bound + 32'(slots[span]) &&
                      32'(pushes[span]) <= Bound - 1 + 32'(slots[span]);
    end
  end

`ifdef FORMAL
  `include "crl_formal_reset.svh"

  always_comb begin
    if (rst_ni) begin
      a_push_room : assert (!queue_push || queue_room);
      a_count_bound : assert (32'(queue_count) <= Bound);
      a_counts : assert (counts_ok);
    end
  end

  for (genvar span = 1; span <= Horizon; span++) begin : gen_span
    always_comb begin
      if (rst_ni && init_done && Spans) begin
        a_span : assert (span_ok[span]);
      end
    end
  end

  always_comb begin
    c_peak : cover (rst_ni && 32'(queue_count) == RetireDepth - 1);
  end
`endif

endmodule
