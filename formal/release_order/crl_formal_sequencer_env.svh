// ============================================================================
// crl_formal_sequencer_env.svh
// Sequencer under proof with its stand-in neighbours
// ============================================================================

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
