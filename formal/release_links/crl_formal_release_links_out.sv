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

  `include "crl_formal_sequencer_env.svh"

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
  `include "crl_formal_reset.svh"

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
