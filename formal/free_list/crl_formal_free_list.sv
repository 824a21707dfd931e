// ============================================================================
// crl_formal_free_list.sv
// Proof wrapper for the order pool free list
// ============================================================================

module crl_formal_free_list #(
    parameter crl_pkg::crl_cfg_t Cfg = '{
        NumPorts: 2,
        NumSessions: 16,
        NumInstruments: 2,
        NumTicks: 64,
        NumOrders: 4,
        MaxInFlight: 4,
        EnAuction: 1'b1,
        EnIceberg: 1'b1,
        EnStp: 1'b1,
        EnPriceBand: 1'b1
    }
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic pop_request_i,
    input logic return_request_i,
    input logic [crl_pkg::slot_w(Cfg)-1:0] return_slot_i,
    input logic [crl_pkg::id_gen_w(Cfg)-1:0] return_generation_i
);

  localparam int unsigned SlotBits = crl_pkg::slot_w(Cfg);
  localparam int unsigned IdSlotBits = crl_pkg::id_slot_w(Cfg);

  typedef logic [crl_pkg::OrderIdW-1:0] id_t;
  typedef logic [SlotBits-1:0] slot_t;

  // --------------------------------------------------------------------------
  // Order pool stand-in
  // --------------------------------------------------------------------------

  // Slots handed out and not yet returned. A return always names one of
  // them, as the retire stream does.
  logic  [Cfg.NumOrders-1:0] held_q;
  logic                      alloc_valid;
  id_t                       alloc_id;
  slot_t                     alloc_slot;
  logic                      alloc_pop;
  logic                      return_valid;
  id_t                       return_id;

  assign alloc_slot   = alloc_id[SlotBits-1:0];
  assign alloc_pop    = pop_request_i & alloc_valid;
  assign return_valid = return_request_i & held_q[return_slot_i];
  assign return_id    = {return_generation_i, (IdSlotBits - SlotBits)'(0), return_slot_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int slot = 0; slot < Cfg.NumOrders; slot++) begin
        if (alloc_pop && alloc_slot == slot_t'(slot)) begin
          held_q[slot] <= 1'b1;
        end else if (return_valid && return_slot_i == slot_t'(slot)) begin
          held_q[slot] <= 1'b0;
        end
      end
    end
  end

  crl_order_pool_free #(
      .Cfg(Cfg)
  ) u_free (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (enable_i),
      .alloc_valid_o (alloc_valid),
      .alloc_id_o    (alloc_id),
      .alloc_pop_i   (alloc_pop),
      .return_valid_i(return_valid),
      .return_id_i   (return_id)
  );

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // A slot held twice in the free list is handed out while still held
  logic slot_in_range;
  logic slot_free;

  assign slot_in_range = alloc_id[IdSlotBits-1:SlotBits] == '0;
  assign slot_free     = !held_q[alloc_slot];

`ifdef FORMAL
  `include "crl_formal_reset.svh"

  always_comb begin
    if (rst_ni && alloc_pop) begin
      a_slot_in_range : assert (slot_in_range);
      a_slot_free : assert (slot_free);
    end
  end

  // A pop past NumOrders can only come from the free FIFO
  logic [SlotBits+1:0] pops_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pops_q <= '0;
    end else if (alloc_pop && pops_q != '1) begin
      pops_q <= pops_q + 1'b1;
    end
  end

  always_comb begin
    c_all_held : cover (rst_ni && held_q == '1);
    c_reuse : cover (rst_ni && 32'(pops_q) > Cfg.NumOrders);
  end
`else
  a_slot_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_pop |-> slot_in_range);

  a_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_pop |-> slot_free);
`endif

endmodule
