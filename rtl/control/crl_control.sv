// ============================================================================
// crl_control.sv
// APB registers, counters, mailbox and cancel-on-disconnect
// ============================================================================

module crl_control #(
    parameter crl_pkg::crl_cfg_t Cfg       = crl_pkg::CfgDefault,
    parameter type               apb_req_t = crl_pkg::crl_apb_req_t,
    parameter type               apb_rsp_t = crl_pkg::crl_apb_rsp_t
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [63:0] time_i,
    output logic        init_done_o,
    input  logic        ready_i,

    // APB4 slave
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,

    output crl_pkg::crl_settings_t settings_o,

    // Admin frames to the sequencer control port
    output logic                ctl_valid_o,
    input  logic                ctl_ready_i,
    output crl_pkg::crl_frame_t ctl_frame_o,

    // Cancel-on-disconnect
    input  logic [     Cfg.NumPorts-1:0] port_failed_i,
    input  logic [     Cfg.NumPorts-1:0] port_idle_i,
    output logic [     Cfg.NumPorts-1:0] port_fail_clear_o,
    output logic                         cod_valid_o,
    input  logic                         cod_ready_i,
    output logic [crl_pkg::SessionW-1:0] cod_session_o,
    output logic [   crl_pkg::PortW-1:0] cod_port_o,

    // Retire stream
    input logic                 retire_valid_i,
    input crl_pkg::crl_retire_t retire_i,

    // Status
    input logic                 [31:0] write_ptr_i,
    input logic                 [31:0] commit_ptr_i,
    input logic                        journal_stopped_i,
    input logic                        replay_active_i,
    input logic                        replay_divergence_i,
    input logic                 [63:0] replay_seq_i,
    input crl_pkg::crl_events_t        events_i,

    output logic irq_o
);

  import crl_pkg::*;

  // The sequencer stamps admin frames itself
  logic unused_time;

  assign unused_time = ^time_i;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  logic                      mailbox_valid;
  logic                      mailbox_ready;
  crl_frame_t                mailbox_frame;
  logic                      request_valid;
  logic                      request_ready;
  logic       [SessionW-1:0] request_session;

  crl_control_regs #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ready_i            (ready_i),
      .apb_req_i          (apb_req_i),
      .apb_rsp_o          (apb_rsp_o),
      .settings_o         (settings_o),
      .mailbox_valid_o    (mailbox_valid),
      .mailbox_ready_i    (mailbox_ready),
      .mailbox_frame_o    (mailbox_frame),
      .cod_valid_o        (request_valid),
      .cod_ready_i        (request_ready),
      .cod_session_o      (request_session),
      .port_failed_i      (port_failed_i),
      .port_fail_clear_o  (port_fail_clear_o),
      .write_ptr_i        (write_ptr_i),
      .commit_ptr_i       (commit_ptr_i),
      .journal_stopped_i  (journal_stopped_i),
      .replay_active_i    (replay_active_i),
      .replay_divergence_i(replay_divergence_i),
      .replay_seq_i       (replay_seq_i),
      .events_i           (events_i),
      .irq_o              (irq_o)
  );

  // --------------------------------------------------------------------------
  // Cancel-on-disconnect
  // --------------------------------------------------------------------------

  crl_control_cod #(
      .Cfg(Cfg)
  ) u_cod (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .init_done_o      (init_done_o),
      .retire_valid_i   (retire_valid_i),
      .retire_i         (retire_i),
      .port_failed_i    (port_failed_i),
      .port_idle_i      (port_idle_i),
      .request_valid_i  (request_valid),
      .request_ready_o  (request_ready),
      .request_session_i(request_session),
      .cod_valid_o      (cod_valid_o),
      .cod_ready_i      (cod_ready_i),
      .cod_session_o    (cod_session_o),
      .cod_port_o       (cod_port_o)
  );

  // --------------------------------------------------------------------------
  // Indicative requests
  // --------------------------------------------------------------------------

  logic       indicative_valid;
  logic       indicative_ready;
  crl_frame_t indicative_frame;

  if (Cfg.EnAuction) begin : gen_indicative
    crl_control_indicative #(
        .Cfg(Cfg)
    ) u_indicative (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .interval_i    (settings_o.indicative_interval),
        .retire_valid_i(retire_valid_i),
        .retire_i      (retire_i),
        .frame_valid_o (indicative_valid),
        .frame_ready_i (indicative_ready),
        .frame_o       (indicative_frame)
    );
  end else begin : gen_no_indicative
    assign indicative_valid = 1'b0;
    assign indicative_frame = '0;

    // Nothing asks for indicative frames in a build without auctions
    logic unused_ready;

    assign unused_ready = indicative_ready;
  end

  // --------------------------------------------------------------------------
  // Control port
  // --------------------------------------------------------------------------

  // Mailbox frames go ahead of indicative requests
  logic       ctl_valid_q;
  crl_frame_t ctl_frame_q;
  logic       ctl_free;

  assign ctl_free         = ready_i & (!ctl_valid_q | ctl_ready_i);
  assign mailbox_ready    = ctl_free & mailbox_valid;
  assign indicative_ready = ctl_free & !mailbox_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_valid_q <= 1'b0;
    end else if (ctl_free) begin
      ctl_valid_q <= mailbox_valid | indicative_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctl_free) begin
      ctl_frame_q <= mailbox_valid ? mailbox_frame : indicative_frame;
    end
  end

  assign ctl_valid_o = ctl_valid_q;
  assign ctl_frame_o = ctl_frame_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_ctl_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctl_valid_o && !ctl_ready_i |=> ctl_valid_o && $stable(
      ctl_frame_o
  ));

  a_ctl_after_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ready_i |-> !ctl_valid_o);
`endif

endmodule
