// ============================================================================
// crl_journal.sv
// Reorder buffer, journal writer and replay reader
// ============================================================================

module crl_journal #(
    parameter crl_pkg::crl_cfg_t Cfg       = crl_pkg::CfgDefault,
    parameter type               axi_req_t = crl_pkg::crl_axi_req_t,
    parameter type               axi_rsp_t = crl_pkg::crl_axi_rsp_t
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                   [63:0] time_i,
    input logic                          ready_i,
    input crl_pkg::crl_settings_t        settings_i,

    // Entry writes from the front pipeline
    input logic                    rob_valid_i,
    input crl_pkg::crl_rob_entry_t rob_entry_i,

    // Results from the matching core
    input  logic                     result_valid_i,
    input  crl_pkg::crl_rob_result_t result_i,
    output logic                     result_stall_o,

    // Reorder buffer state
    output logic [crl_pkg::RobW-1:0] rob_head_o,
    output logic                     retire_msg_o,

    // Retire stream
    output logic                 retire_valid_o,
    input  logic                 retire_ready_i,
    output crl_pkg::crl_retire_t retire_o,

    // Journal ring on AXI4
    output axi_req_t        axi_req_o,
    input  axi_rsp_t        axi_rsp_i,
    output logic     [31:0] write_ptr_o,
    output logic     [31:0] commit_ptr_o,
    output logic     [31:0] commit_units_o,
    output logic            stopped_o,

    // Replay
    output logic                         replay_valid_o,
    input  logic                         replay_ready_i,
    output crl_pkg::crl_seq_msg_t        replay_msg_o,
    output logic                         suppress_o,
    output logic                         replay_active_o,
    output logic                         replay_divergence_o,
    output logic                  [63:0] replay_seq_o,

    output crl_pkg::crl_events_t events_o
);

  import crl_pkg::*;

  localparam int unsigned ItemDepth = 4;
  localparam int unsigned ItemCountW = $clog2(ItemDepth + 1);

  // --------------------------------------------------------------------------
  // Reorder buffer
  // --------------------------------------------------------------------------

  logic        rob_item_valid;
  logic        rob_item_ready;
  crl_retire_t rob_item;
  logic        rob_retire_valid;
  logic        rob_retire_ready;

  crl_journal_rob #(
      .Cfg(Cfg)
  ) u_rob (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rob_valid_i   (rob_valid_i),
      .rob_entry_i   (rob_entry_i),
      .result_valid_i(result_valid_i),
      .result_i      (result_i),
      .result_stall_o(result_stall_o),
      .rob_head_o    (rob_head_o),
      .retire_msg_o  (retire_msg_o),
      .retire_valid_o(rob_retire_valid),
      .retire_ready_i(rob_retire_ready),
      .retire_o      (retire_o),
      .item_valid_o  (rob_item_valid),
      .item_ready_i  (rob_item_ready),
      .item_o        (rob_item),
      .journal_i     (!settings_i.replay_mode)
  );

  // --------------------------------------------------------------------------
  // Journal queue
  // --------------------------------------------------------------------------

  logic                         item_push_ready;
  logic                         item_valid;
  logic                         item_ready;
  crl_retire_t                  item;
  /* verilator lint_off UNUSEDSIGNAL */  // the writer paces itself on valid and ready
  logic        [ItemCountW-1:0] item_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Replayed messages are compared with the ring, not written to it again.
  assign rob_item_ready = item_push_ready || settings_i.replay_mode;

  crl_fifo #(
      .T    (crl_retire_t),
      .Depth(ItemDepth)
  ) u_items (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rob_item_valid && !settings_i.replay_mode),
      .in_ready_o (item_push_ready),
      .in_data_i  (rob_item),
      .out_valid_o(item_valid),
      .out_ready_i(item_ready),
      .out_data_o (item),
      .count_o    (item_count)
  );

  // --------------------------------------------------------------------------
  // Ring writer
  // --------------------------------------------------------------------------

  logic            journal_retry;
  axi_req_t        writer_req;
  /* verilator lint_off UNUSEDSIGNAL */  // the reader leaves its write channels at zero
  axi_req_t        replay_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            replay_done;
  logic     [31:0] replay_end_ptr;
  logic     [55:0] replay_record_count;
  logic     [63:0] replay_next_gseq;

  crl_journal_writer #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_writer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .time_i         (time_i),
      .ready_i        (ready_i),
      .settings_i     (settings_i),
      .item_valid_i   (item_valid),
      .item_ready_o   (item_ready),
      .item_i         (item),
      .axi_req_o      (writer_req),
      .axi_rsp_i      (axi_rsp_i),
      .write_ptr_o    (write_ptr_o),
      .commit_ptr_o   (commit_ptr_o),
      .commit_units_o (commit_units_o),
      .stopped_o      (stopped_o),
      .retry_o        (journal_retry),
      .restart_i      (replay_done),
      .restart_ptr_i  (replay_end_ptr),
      .restart_count_i(replay_record_count),
      .restart_gseq_i (replay_next_gseq)
  );

  // --------------------------------------------------------------------------
  // Replay
  // --------------------------------------------------------------------------

  logic replay_mismatch;
  logic replay_wait;

  crl_journal_replay #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_replay (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ready_i       (ready_i),
      .settings_i    (settings_i),
      .axi_req_o     (replay_req),
      .axi_rsp_i     (axi_rsp_i),
      .replay_valid_o(replay_valid_o),
      .replay_ready_i(replay_ready_i),
      .replay_msg_o  (replay_msg_o),
      .retire_fire_i (retire_valid_o && retire_ready_i),
      .retire_i      (retire_o),
      .active_o      (replay_active_o),
      .divergence_o  (replay_divergence_o),
      .mismatch_o    (replay_mismatch),
      .wait_o        (replay_wait),
      .seq_o         (replay_seq_o),
      .done_o        (replay_done),
      .end_ptr_o     (replay_end_ptr),
      .record_count_o(replay_record_count),
      .next_gseq_o   (replay_next_gseq)
  );

  // Outputs stop after the record that halts replay. That record is offered
  // to the formatter in the cycle of the compare and still leaves; every
  // later beat is offered with the divergence flag set and is suppressed.
  assign suppress_o = settings_i.replay_mode &&
                      (!settings_i.replay_outputs || replay_divergence_o);

  // --------------------------------------------------------------------------
  // Replay retire hold
  // --------------------------------------------------------------------------

  // A replayed beat is held back until its journaled result has been read,
  // because a slow host read would otherwise look like a divergence. The
  // journaled results always follow their input record in the ring, so the
  // reader never waits on a held beat. A beat already presented stays valid
  // until it is taken.
  logic retire_shown_q;
  logic retire_hold;

  assign retire_hold      = replay_wait && !retire_shown_q;
  assign retire_valid_o   = rob_retire_valid && !retire_hold;
  assign rob_retire_ready = retire_ready_i && !retire_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_shown_q <= 1'b0;
    end else begin
      retire_shown_q <= retire_valid_o && !retire_ready_i;
    end
  end

  // --------------------------------------------------------------------------
  // AXI4 master
  // --------------------------------------------------------------------------

  // The writer drives the write channels and the reader the read channels.
  always_comb begin
    axi_req_o          = writer_req;
    axi_req_o.ar_valid = replay_req.ar_valid;
    axi_req_o.ar       = replay_req.ar;
    axi_req_o.r_ready  = replay_req.r_ready;
  end

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------

  // The mismatch event is registered because the replay compare behind it
  // would otherwise run on into the counter decode in control. Its count
  // lands one cycle later.
  logic replay_mismatch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_mismatch_q <= 1'b0;
    end else begin
      replay_mismatch_q <= replay_mismatch;
    end
  end

  always_comb begin
    events_o                 = '0;
    events_o.retire_msg      = retire_msg_o;
    events_o.journal_retry   = journal_retry;
    events_o.replay_mismatch = replay_mismatch_q;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_retire_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    retire_valid_o && !retire_ready_i |=> retire_valid_o && $stable(
      retire_o
  ));
`endif

endmodule
