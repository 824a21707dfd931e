// ============================================================================
// crl_tb_time.sv
// Disciplined nanosecond time source
// ============================================================================

// The engine needs a non-decreasing nanosecond count, so the source steps
// 2 ns per cycle (533 MHz is 1.876 ns) and keeps running through reset.
// A restart request sets it back to its start value for repeated runs.
module crl_tb_time
  import crl_tb_pkg::*;
(
    input  logic        clk_i,
    output logic [63:0] time_o
);

  bit started;

  always @(posedge clk_i) begin
    if (!started || time_restart) begin
      time_o <= time_start_ns;
      now_ns       = time_start_ns;
      started      = 1'b1;
      time_restart = 1'b0;
    end else begin
      time_o <= time_o + 64'd2;
      now_ns = time_o + 64'd2;
    end
  end

endmodule
