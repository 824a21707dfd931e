// ============================================================================
// crl_formal_release_links_out.sv
// Proof wrapper for root pops reaching the release register
// ============================================================================

module crl_formal_release_links_out #(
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
  // Root pops
  // --------------------------------------------------------------------------

  // Every pop of the root head is owed to the release output with the stamp
  // and port it had. At most one is owed at a time, so the releases leave in
  // the order of the pops, each exactly once.
  logic                       root_pop;
  logic           [     63:0] root_stamp;
  logic           [PortW-1:0] root_port;
  logic                       owed_q;
  logic           [     63:0] owed_stamp_q;
  logic           [PortW-1:0] owed_port_q;
  crl_seq_flags_t             release_flags;

  assign root_pop      = u_sequencer.root_pop;
  assign root_stamp    = u_sequencer.slot_stamp[0];
  assign root_port     = u_sequencer.slot_entry[0].port;
  assign release_flags = crl_seq_flags_t'(release_msg.frame.header.flags);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q       <= 1'b0;
      owed_stamp_q <= '0;
      owed_port_q  <= '0;
    end else if (root_pop) begin
      owed_q       <= 1'b1;
      owed_stamp_q <= root_stamp;
      owed_port_q  <= root_port;
    end else if (released) begin
      owed_q <= 1'b0;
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
    if (rst_ni) begin
      a_pop_when_free : assert (!root_pop || !owed_q || released);
      a_release_owed : assert (release_valid == owed_q);
    end
    if (rst_ni && owed_q) begin
      a_release_as_popped : assert (release_msg.frame.timestamp == owed_stamp_q &&
                                    release_flags.port == owed_port_q);
    end
  end

  always_comb begin
    c_second_release : cover (rst_ni && released && root_pop);
  end
`endif

endmodule
