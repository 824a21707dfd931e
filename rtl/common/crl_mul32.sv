// ============================================================================
// crl_mul32.sv
// Four-stage unsigned 32x32 multiplier
// ============================================================================

module crl_mul32 (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        in_valid_i,
    input  logic [31:0] a_i,
    input  logic [31:0] b_i,
    output logic        out_valid_o,
    output logic [63:0] product_o
);

  localparam int unsigned HalfBits = 16;
  localparam int unsigned ByteBits = 8;
  localparam int unsigned Latency = 4;

  typedef logic [HalfBits-1:0] half_t;
  typedef logic [HalfBits+ByteBits-1:0] slice_t;
  typedef logic [2*HalfBits-1:0] partial_t;

  // ----------------------------------------------------------------------------
  // Stage 1: 16x8 slices
  // ----------------------------------------------------------------------------

  // A 16x16 multiply does not fit one cycle at the slow corner, so each one
  // is split into two 16x8 slices that are summed in the next stage.
  half_t  [1:0] a_half;
  slice_t [1:0] low_slice_q;
  slice_t [1:0] high_slice_q;
  slice_t [1:0] low_high_slice_q;
  slice_t [1:0] high_low_slice_q;

  assign a_half[0] = a_i[HalfBits-1:0];
  assign a_half[1] = a_i[2*HalfBits-1:HalfBits];

  always_ff @(posedge clk_i) begin
    for (int unsigned part = 0; part < 2; part++) begin
      low_slice_q[part]      <= a_half[0] * b_i[part*ByteBits+:ByteBits];
      high_slice_q[part]     <= a_half[1] * b_i[HalfBits+part*ByteBits+:ByteBits];
      low_high_slice_q[part] <= a_half[0] * b_i[HalfBits+part*ByteBits+:ByteBits];
      high_low_slice_q[part] <= a_half[1] * b_i[part*ByteBits+:ByteBits];
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 2: partial products
  // ----------------------------------------------------------------------------

  partial_t low_low_q;
  partial_t low_high_q;
  partial_t high_low_q;
  partial_t high_high_q;

  always_ff @(posedge clk_i) begin
    low_low_q   <= partial_t'(low_slice_q[0]) + {low_slice_q[1], ByteBits'(0)};
    low_high_q  <= partial_t'(low_high_slice_q[0]) + {low_high_slice_q[1], ByteBits'(0)};
    high_low_q  <= partial_t'(high_low_slice_q[0]) + {high_low_slice_q[1], ByteBits'(0)};
    high_high_q <= partial_t'(high_slice_q[0]) + {high_slice_q[1], ByteBits'(0)};
  end

  // ----------------------------------------------------------------------------
  // Stage 3: cross sum
  // ----------------------------------------------------------------------------

  logic     [2*HalfBits:0] cross_q;
  partial_t                outer_low_q;
  partial_t                outer_high_q;

  always_ff @(posedge clk_i) begin
    cross_q      <= {1'b0, low_high_q} + {1'b0, high_low_q};
    outer_low_q  <= low_low_q;
    outer_high_q <= high_high_q;
  end

  // ----------------------------------------------------------------------------
  // Stage 4: final add
  // ----------------------------------------------------------------------------

  // The low 16 bits of the product need no add, so the carry chain is 48 bits.
  logic [3*HalfBits-1:0] upper_sum;

  assign upper_sum = {outer_high_q, outer_low_q[2*HalfBits-1:HalfBits]} + (3 * HalfBits)'(cross_q);

  always_ff @(posedge clk_i) begin
    product_o <= {upper_sum, outer_low_q[HalfBits-1:0]};
  end

  // ----------------------------------------------------------------------------
  // Valid pipeline
  // ----------------------------------------------------------------------------

  logic [Latency-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], in_valid_i};
    end
  end

  assign out_valid_o = valid_q[Latency-1];

  // ----------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (Latency == crl_pkg::MulLatency)
    else $fatal(1, "crl_mul32: latency %0d differs from crl_pkg::MulLatency", Latency);
  end

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> ##Latency out_valid_o);

  a_product :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> ##Latency product_o == $past(
      a_i, Latency
  ) * $past(
      b_i, Latency
  ));
`endif

endmodule
