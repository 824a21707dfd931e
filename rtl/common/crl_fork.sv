// ============================================================================
// crl_fork.sv
// Valid/ready fork to several consumers
// ============================================================================

module crl_fork #(
    parameter int unsigned NumOut = 2
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    output logic [NumOut-1:0] out_valid_o,
    input  logic [NumOut-1:0] out_ready_i
);

  // ----------------------------------------------------------------------------
  // Taken flags
  // ----------------------------------------------------------------------------

  // Each consumer takes the beat once. Its valid then drops while the others
  // catch up, and every flag clears when the last one has taken it.
  logic [NumOut-1:0] taken_q;
  logic [NumOut-1:0] done;

  assign out_valid_o = {NumOut{in_valid_i}} & ~taken_q;
  assign done        = taken_q | out_ready_i;
  assign in_ready_o  = &done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else if (in_valid_i) begin
      taken_q <= in_ready_o ? '0 : taken_q | (out_valid_o & out_ready_i);
    end
  end

  // ----------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_input_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_ready_o |=> in_valid_i);

  a_taken_needs_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !in_valid_i |-> taken_q == '0);
`endif

endmodule
