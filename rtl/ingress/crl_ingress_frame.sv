// ============================================================================
// crl_ingress_frame.sv
// Gateway frame assembly and field checks
// ============================================================================

module crl_ingress_frame #(
    parameter crl_pkg::crl_cfg_t Cfg        = crl_pkg::CfgDefault,
    parameter type               axis_req_t = crl_pkg::crl_axis_req_t,
    parameter type               axis_rsp_t = crl_pkg::crl_axis_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic open_i,

    // Gateway receive
    /* verilator lint_off UNUSEDSIGNAL */  // tkeep is all ones by protocol, tdest is for transmit
    input  axis_req_t rx_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output axis_rsp_t rx_rsp_o,

    // Pending frame towards the session stage
    output logic                                  pending_valid_o,
    input  logic                                  pending_pop_i,
    output crl_pkg::crl_frame_t                   pending_frame_o,
    output logic                            [7:0] pending_reason_o,
    output crl_ingress_pkg::pending_count_t       pending_count_o,
    output logic                                  received_o
);

  import crl_pkg::*;
  import crl_ingress_pkg::PendingDepth;
  import crl_ingress_pkg::PendingBits;

  localparam int unsigned LastBeat = BeatsPerFrame - 1;

  typedef struct packed {
    logic [7:0] reason;
    crl_frame_t frame;
  } pending_t;

  // --------------------------------------------------------------------------
  // Field checks
  // --------------------------------------------------------------------------

  function automatic logic gateway_type(logic [7:0] msg_type);
    case (msg_type)
      MsgNewOrder, MsgCancel, MsgModify, MsgMassCancel, MsgHeartbeat, MsgSessionDown: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  localparam crl_body_new_t NewReserved = '{reserved: '1, default: '0};
  localparam crl_body_cancel_t CancelReserved = '{reserved: '1, reserved_high: '1, default: '0};
  localparam crl_body_modify_t ModifyReserved = '{reserved: '1, default: '0};
  localparam crl_body_mass_t MassReserved = '{reserved: '1, default: '0};

  function automatic logic reserved_clear(logic [7:0] msg_type, logic [127:0] body);
    case (msg_type)
      MsgNewOrder:   return (body & NewReserved) == '0;
      MsgCancel:     return (body & CancelReserved) == '0;
      MsgModify:     return (body & ModifyReserved) == '0;
      MsgMassCancel: return (body & MassReserved) == '0;
      default:       return body == '0;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Assembly
  // --------------------------------------------------------------------------

  logic       [            1:0]       beat_q;
  logic                               discard_q;
  logic       [   LastBeat-1:0][63:0] beats_q;
  logic                               pending_ready;
  logic                               beat_taken;
  logic                               push;
  crl_frame_t                         frame;
  pending_t                           pending_in;
  pending_t                           pending_out;
  logic       [PendingBits-1:0]       pending_count;

  assign rx_rsp_o.tready = open_i & pending_ready;
  assign beat_taken      = rx_req_i.tvalid & rx_rsp_o.tready;
  assign received_o      = beat_taken & rx_req_i.tlast;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q    <= '0;
      discard_q <= 1'b0;
    end else if (beat_taken) begin
      if (discard_q) begin
        discard_q <= ~rx_req_i.tlast;
      end else if (beat_q == 2'(LastBeat)) begin
        discard_q <= ~rx_req_i.tlast;
        beat_q    <= '0;
      end else if (rx_req_i.tlast) begin
        beat_q <= '0;
      end else begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_taken && !discard_q && beat_q != 2'(LastBeat)) begin
      beats_q[beat_q] <= rx_req_i.tdata;
    end
  end

  // Beats not yet received read as zero in a truncated frame
  always_comb begin
    logic [BeatsPerFrame-1:0][63:0] words;
    for (int unsigned beat = 0; beat < BeatsPerFrame; beat++) begin
      if (beat == 32'(beat_q)) begin
        words[beat] = rx_req_i.tdata;
      end else if (beat < 32'(beat_q)) begin
        words[beat] = beats_q[beat];
      end else begin
        words[beat] = '0;
      end
    end
    frame = crl_frame_t'(words);
  end

  assign push = beat_taken & ~discard_q & ((beat_q == 2'(LastBeat)) | rx_req_i.tlast);

  always_comb begin
    pending_in.frame  = frame;
    pending_in.reason = RsnNone;
    if (beat_q != 2'(LastBeat) || !rx_req_i.tlast || !gateway_type(
            frame.header.msg_type
        ) || frame.header.flags != '0 || !reserved_clear(
            frame.header.msg_type, frame.body
        )) begin
      pending_in.reason = RsnMalformed;
    end else if (frame.header.msg_type != MsgHeartbeat &&
                 32'(frame.header.session) >= Cfg.NumSessions) begin
      pending_in.reason = RsnUnknownSession;
    end
  end

  // --------------------------------------------------------------------------
  // Pending buffer
  // --------------------------------------------------------------------------

  crl_fifo #(
      .T    (pending_t),
      .Depth(PendingDepth)
  ) u_pending (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (pending_ready),
      .in_data_i  (pending_in),
      .out_valid_o(pending_valid_o),
      .out_ready_i(pending_pop_i),
      .out_data_o (pending_out),
      .count_o    (pending_count)
  );

  assign pending_frame_o  = pending_out.frame;
  assign pending_count_o  = pending_count;
  assign pending_reason_o = pending_out.reason;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_push_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> pending_ready);

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(pending_count) <= PendingDepth);

  a_pop_needs_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_pop_i |-> pending_valid_o);

  a_closed_takes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !open_i |-> !beat_taken);
`endif

endmodule
