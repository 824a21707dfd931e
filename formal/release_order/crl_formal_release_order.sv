// ============================================================================
// crl_formal_release_order.sv
// Proof wrapper for the fair sequencer release order
// ============================================================================

module crl_formal_release_order #(
    parameter crl_pkg::crl_cfg_t Cfg = '{
        NumPorts: 2,
        NumSessions: 16,
        NumInstruments: 2,
        NumTicks: 64,
        NumOrders: 1024,
        MaxInFlight: 4,
        EnAuction: 1'b1,
        EnIceberg: 1'b1,
        EnStp: 1'b1,
        EnPriceBand: 1'b1
    }
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [             1:0]      time_step_i,
    input logic [             2:0]      skew_i,
    input logic [Cfg.NumPorts-1:0]      port_request_i,
    input logic [Cfg.NumPorts-1:0]      heartbeat_i,
    input logic [Cfg.NumPorts-1:0][1:0] stamp_step_i,
    input logic                         control_request_i,
    input logic                         retire_request_i,
    input logic                         stop_i,
    input logic                         release_ready_i
);

  import crl_pkg::*;

  localparam int unsigned PortCount = Cfg.NumPorts;
  localparam int unsigned NumInputs = PortCount + 1;
  localparam int unsigned CreditBits = $clog2(Cfg.MaxInFlight + 1);

  // --------------------------------------------------------------------------
  // Ingress, control and reorder buffer stand-in
  // --------------------------------------------------------------------------

  // Port timestamps never fall, as ingress rejects a frame stamped below
  // the port's previous one, and time_i never falls. An offered entry is
  // held until it is taken.
  logic            [          63:0]       time_q;
  logic            [ PortCount-1:0][63:0] last_stamp_q;
  logic            [ PortCount-1:0]       port_valid_q;
  crl_port_entry_t [ PortCount-1:0]       port_entry_q;
  logic                                   control_valid_q;
  logic            [CreditBits-1:0]       in_flight_q;

  logic            [ PortCount-1:0]       port_ready;
  logic                                   control_ready;
  crl_settings_t                          settings;
  logic                                   release_valid;
  crl_seq_msg_t                           release_msg;
  logic                                   released;
  logic                                   retire;

  assign released = release_valid && release_ready_i;
  assign retire   = retire_request_i && (in_flight_q != '0);

  always_comb begin
    settings         = '0;
    settings.skew_ns = 14'(skew_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q          <= '0;
      last_stamp_q    <= '0;
      port_valid_q    <= '0;
      port_entry_q    <= '0;
      control_valid_q <= 1'b0;
      in_flight_q     <= '0;
    end else begin
      time_q <= time_q + 64'(time_step_i);

      for (int port = 0; port < PortCount; port++) begin
        if (port_valid_q[port] && port_ready[port]) begin
          port_valid_q[port] <= 1'b0;
          last_stamp_q[port] <= port_entry_q[port].frame.timestamp;
        end else if (!port_valid_q[port] && port_request_i[port]) begin
          port_valid_q[port]                 <= 1'b1;
          port_entry_q[port].heartbeat       <= heartbeat_i[port];
          port_entry_q[port].frame.timestamp <= last_stamp_q[port] + 64'(stamp_step_i[port]);
        end
      end

      if (control_valid_q && control_ready) begin
        control_valid_q <= 1'b0;
      end else if (control_request_i) begin
        control_valid_q <= 1'b1;
      end

      in_flight_q <= in_flight_q + CreditBits'(released) - CreditBits'(retire);
    end
  end

  crl_sequencer #(
      .Cfg(Cfg)
  ) u_sequencer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .time_i         (time_q),
      .settings_i     (settings),
      .port_valid_i   (port_valid_q),
      .port_ready_o   (port_ready),
      .port_entry_i   (port_entry_q),
      .ctl_valid_i    (control_valid_q),
      .ctl_ready_o    (control_ready),
      .ctl_frame_i    ('0),
      .replay_valid_i (1'b0),
      .replay_ready_o (),
      .replay_msg_i   ('0),
      .retire_msg_i   (retire),
      .stop_i         (stop_i),
      .release_valid_o(release_valid),
      .release_ready_i(release_ready_i),
      .release_o      (release_msg),
      .events_o       ()
  );

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // Releases must leave in (effective timestamp, rank) order, where the rank
  // rotates with the timestamp
  function automatic logic [PortW-1:0] rank_of(logic [63:0] stamp, logic [PortW-1:0] port);
    int unsigned base;
    base = 32'(stamp[PortW-1:0]) % NumInputs;
    return PortW'((32'(port) + NumInputs - base) % NumInputs);
  endfunction

  crl_seq_flags_t             release_flags;
  logic           [     63:0] release_stamp;
  logic           [PortW-1:0] release_rank;
  logic                       have_last_q;
  logic           [     63:0] last_release_stamp_q;
  logic           [PortW-1:0] last_release_rank_q;
  logic                       in_order;

  assign release_flags = crl_seq_flags_t'(release_msg.frame.header.flags);
  assign release_stamp = release_msg.frame.timestamp;
  assign release_rank = rank_of(release_stamp, release_flags.port);
  assign in_order      = !have_last_q || release_stamp > last_release_stamp_q ||
                         (release_stamp == last_release_stamp_q &&
                          release_rank >= last_release_rank_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_last_q          <= 1'b0;
      last_release_stamp_q <= '0;
      last_release_rank_q  <= '0;
    end else if (released) begin
      have_last_q          <= 1'b1;
      last_release_stamp_q <= release_stamp;
      last_release_rank_q  <= release_rank;
    end
  end

`ifdef FORMAL
  // Every trace starts in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  always_comb begin
    if (rst_ni && released) begin
      a_release_in_order : assert (in_order);
    end
  end

  always_comb begin
    c_second_release : cover (rst_ni && released && have_last_q);
    c_tie : cover (rst_ni && released && have_last_q && release_stamp == last_release_stamp_q);
  end
`else
  a_release_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) released |-> in_order);
`endif

endmodule
