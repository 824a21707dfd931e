// ============================================================================
// crl_match_link_check.sv
// Link read timing of the matching core
// ============================================================================

// Bound into every crl_match of the book testbench. An op that takes link
// read data at c2 or c8 must find its own slot read two cycles before, and
// every link write must also raise the request.
module crl_match_link_check
  import crl_pkg::*;
  import crl_match_pkg::*;
#(
    parameter crl_cfg_t Cfg = CfgDefault
) (
    input logic             clk_i,
    input logic             rst_ni,
    input op_t [LastStage:0] op_q,
    input logic             next_req_o,
    input logic             next_we_o,
    input logic [SlotW-1:0] next_addr_o
);

  // Reads of the last two cycles
  logic [1:0]            read_q;
  logic [1:0][SlotW-1:0] read_slot_q;

  always_ff @(posedge clk_i) begin
    read_q      <= {read_q[0], next_req_o & ~next_we_o};
    read_slot_q <= {read_slot_q[0], next_addr_o};
  end

  // Ops that use the read data
  logic takes_link2;
  logic takes_link8;

  assign takes_link2 = op_q[2].valid && op_q[2].kind inside {OpNamed, OpWalk} &&
                       32'(op_q[2].slot) < Cfg.NumOrders && !op_q[2].next_hit;
  assign takes_link8 = op_q[8].valid && !op_q[8].find &&
                       ((op_q[8].kind inside {OpFill, OpSweep, OpCross}) ||
                        (op_q[8].kind == OpScan && op_q[8].agg.stp_mode != StpNone &&
                         op_q[8].agg.stp_group != '0));

  a_link_write_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_we_o |-> next_req_o);

  a_link_read_c2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      takes_link2 |-> read_q[1] && read_slot_q[1] == op_q[2].slot);

  a_link_read_c8 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      takes_link8 |-> read_q[1] && read_slot_q[1] == op_q[8].slot);

  // Evidence that both checks see traffic
  logic [31:0] uses2_q;
  logic [31:0] uses8_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uses2_q <= '0;
      uses8_q <= '0;
    end else begin
      uses2_q <= uses2_q + 32'(takes_link2);
      uses8_q <= uses8_q + 32'(takes_link8);
    end
  end

  final begin
    $display("crl_match_link_check %m: %0d reads used at c2, %0d at c8", uses2_q, uses8_q);
  end

endmodule

bind crl_match crl_match_link_check #(.Cfg(Cfg)) u_link_check (.*);
