// ============================================================================
// crl_control_indicative.sv
// Periodic indicative requests for instruments in call
// ============================================================================

module crl_control_indicative #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [31:0] interval_i,

    input logic                 retire_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the message type, body instrument, result and last flag are read
    input crl_pkg::crl_retire_t retire_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                frame_valid_o,
    input  logic                frame_ready_i,
    output crl_pkg::crl_frame_t frame_o
);

  import crl_pkg::*;

  localparam int unsigned NumInstr = Cfg.NumInstruments;
  localparam int unsigned InstrW = clog2_min1(NumInstr);
  // The find-first-set cell works on whole 32-bit groups
  localparam int unsigned SearchW = (NumInstr <= 64) ? 64 : 2 ** $clog2(NumInstr);
  localparam int unsigned SearchIdW = $clog2(SearchW);

  typedef enum logic [1:0] {
    StIdle,
    StSearch,
    StWait,
    StSend
  } state_e;

  // --------------------------------------------------------------------------
  // Book state from the retire stream
  // --------------------------------------------------------------------------

  logic [NumInstr-1:0] in_call_q;
  logic [NumInstr-1:0] changed_q;
  logic [NumInstr-1:0] pending_q;
  logic [NumInstr-1:0] sent;
  logic [  InstrW-1:0] retire_instr;
  logic [  InstrW-1:0] indicative_instr;
  logic                book_change;
  logic                state_change;
  logic                indicative_done;
  /* verilator lint_off UNUSEDSIGNAL */  // only the instrument of the body is read
  crl_body_mass_t      retire_body;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumInstr-1:0] candidates;

  assign retire_body      = crl_body_mass_t'(retire_i.frame.body);
  assign retire_instr     = InstrW'(retire_i.result.instrument);
  assign indicative_instr = InstrW'(retire_body.instrument);
  assign book_change      = retire_valid_i & (retire_i.result.kind inside {ResPlace, ResFill,
                                                                            ResCancel, ResReduce,
                                                                            ResUnlink});
  assign state_change     = retire_valid_i & (retire_i.result.kind == ResState);
  assign indicative_done  = retire_valid_i & retire_i.last &
                            (retire_i.frame.header.msg_type == MsgIndicative) &
                            (32'(retire_body.instrument) < NumInstr);

  assign candidates = in_call_q & changed_q & ~pending_q;

  // The changed flag clears when an indicative message retires, not when it
  // is queued. Changes that retire between the two are older than the
  // indicative in sequence order and are already in its result, and the
  // pending flag keeps a second request for the instrument out meanwhile.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_call_q <= '0;
      changed_q <= '0;
      pending_q <= '0;
    end else begin
      pending_q <= pending_q | sent;
      if (indicative_done) begin
        changed_q[indicative_instr] <= 1'b0;
        pending_q[indicative_instr] <= 1'b0;
      end
      if (book_change) begin
        changed_q[retire_instr] <= 1'b1;
      end
      if (state_change) begin
        in_call_q[retire_instr] <= (retire_i.result.state == StateCall);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Interval timer
  // --------------------------------------------------------------------------

  logic [31:0] timer_q;
  logic        expired;

  assign expired = (interval_i != '0) && (timer_q >= interval_i - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
    end else if (interval_i == '0 || expired) begin
      timer_q <= '0;
    end else begin
      timer_q <= timer_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Scan
  // --------------------------------------------------------------------------

  state_e                 state_q;
  logic   [  SearchW-1:0] scan_q;
  logic                   found_valid;
  logic                   found;
  logic   [SearchIdW-1:0] found_index;
  logic   [   InstrW-1:0] send_q;
  logic                   send_done;

  crl_ffs #(
      .Width  (SearchW),
      .Highest(1'b0)
  ) u_ffs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (state_q == StSearch),
      .in_bits_i  (scan_q),
      .out_valid_o(found_valid),
      .out_found_o(found),
      .out_index_o(found_index)
  );

  assign send_done = (state_q == StSend) & frame_ready_i;

  always_comb begin
    sent = '0;
    if (send_done) begin
      sent[send_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      scan_q  <= '0;
      send_q  <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (expired) begin
            scan_q  <= SearchW'(candidates);
            state_q <= StSearch;
          end
        end
        StSearch: state_q <= StWait;
        StWait: begin
          if (found_valid) begin
            send_q  <= InstrW'(found_index);
            state_q <= found ? StSend : StIdle;
          end
        end
        StSend: begin
          if (frame_ready_i) begin
            scan_q[SearchIdW'(send_q)] <= 1'b0;
            state_q                    <= StSearch;
          end
        end
        default:  state_q <= StIdle;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Frame
  // --------------------------------------------------------------------------

  crl_body_mass_t body;

  always_comb begin
    body                    = '0;
    body.instrument         = 16'(send_q);
    frame_o                 = '0;
    frame_o.header.msg_type = MsgIndicative;
    frame_o.body            = body;
  end

  assign frame_valid_o = (state_q == StSend);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_found_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      found_valid && found && state_q == StWait |-> 32'(found_index) < NumInstr);

  a_no_second_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      frame_valid_o |-> !pending_q[send_q]);

  a_frame_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      frame_valid_o && !frame_ready_i |=> frame_valid_o && $stable(
      send_q
  ));
`endif

endmodule
