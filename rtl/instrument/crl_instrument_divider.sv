// ============================================================================
// crl_instrument_divider.sv
// Serial reciprocal of a 16-bit divisor
// ============================================================================

module crl_instrument_divider #(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is taken for uniformity; the divider has one size
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        start_i,
    input  logic [15:0] divisor_i,
    output logic        busy_o,
    output logic        done_o,
    output logic [31:0] reciprocal_o
);

  localparam int unsigned QuotientBits = 32;
  localparam int unsigned DivisorBits = 16;
  localparam int unsigned StepBits = $clog2(QuotientBits);

  typedef logic [StepBits-1:0] step_t;

  // The result is ceil(2^32 / divisor), taken as floor((2^32 - 1) / divisor)
  // plus one, so the dividend is all ones and its next bit is always 1. A
  // divisor of 1 wraps to 0 and the front uses the dividend itself instead.
  logic  [ DivisorBits-1:0] divisor_q;
  logic  [ DivisorBits-1:0] remainder_q;
  logic  [QuotientBits-1:0] quotient_q;
  step_t                    step_q;
  logic  [   DivisorBits:0] shifted;
  logic                     fits;

  assign shifted = {remainder_q, 1'b1};
  assign fits    = shifted >= {1'b0, divisor_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_o <= 1'b0;
      done_o <= 1'b0;
      step_q <= '0;
    end else begin
      done_o <= 1'b0;
      if (start_i) begin
        busy_o <= 1'b1;
        step_q <= '0;
      end else if (busy_o) begin
        step_q <= step_q + 1'b1;
        if (step_q == step_t'(QuotientBits - 1)) begin
          busy_o <= 1'b0;
          done_o <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      divisor_q   <= divisor_i;
      remainder_q <= '0;
      quotient_q  <= '0;
    end else if (busy_o) begin
      remainder_q <= fits ? DivisorBits'(shifted - {1'b0, divisor_q}) : shifted[DivisorBits-1:0];
      quotient_q  <= {quotient_q[QuotientBits-2:0], fits};
    end
  end

  assign reciprocal_o = quotient_q + 1'b1;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_no_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o);

  a_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_o && divisor_q > 16'd1 |->
      64'(reciprocal_o) == ((64'd1 << QuotientBits) + 64'(divisor_q) - 1) / 64'(divisor_q));
`endif

endmodule
