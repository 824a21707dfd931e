// ============================================================================
// crl_formal_link_port.sv
// Proof wrapper for the order pool next-link port
// ============================================================================

module crl_formal_link_port #(
    parameter crl_pkg::crl_cfg_t Cfg = '{
        NumPorts: 2,
        NumSessions: 16,
        NumInstruments: 2,
        NumTicks: 64,
        NumOrders: 16,
        MaxInFlight: 4,
        EnAuction: 1'b1,
        EnIceberg: 1'b1,
        EnStp: 1'b1,
        EnPriceBand: 1'b1
    }
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            request_i,
    input logic                            write_i,
    input logic [crl_pkg::slot_w(Cfg)-1:0] address_i,
    input logic [crl_pkg::slot_w(Cfg)-1:0] data_i
);

  import crl_pkg::*;

  localparam int unsigned SlotBits = slot_w(Cfg);

  typedef logic [SlotBits-1:0] slot_t;

  // --------------------------------------------------------------------------
  // Matching core stand-in
  // --------------------------------------------------------------------------

  // Requests start once the reset walk is done. Every other input of the
  // pool is held idle, and only the link port and init_done_o are read.
  logic             init_done;
  logic             request;
  logic [SlotW-1:0] next_rdata;

  assign request = request_i & init_done;

  crl_order_pool #(
      .Cfg(Cfg)
  ) u_pool (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .init_done_o         (init_done),
      .alloc_pop_i         (1'b0),
      .order_req_i         (1'b0),
      .order_we_i          (1'b0),
      .order_addr_i        ('0),
      .order_wdata_i       ('0),
      .next_req_i          (request),
      .next_we_i           (write_i),
      .next_addr_i         (SlotW'(address_i)),
      .next_wdata_i        (SlotW'(data_i)),
      .next_rdata_o        (next_rdata),
      .prev_req_i          (1'b0),
      .prev_we_i           (1'b0),
      .prev_addr_i         ('0),
      .prev_wdata_i        ('0),
      .session_head_read_i (1'b0),
      .session_head_index_i('0),
      .session_next_read_i (1'b0),
      .session_next_index_i('0),
      .retire_valid_i      (1'b0),
      .retire_i            ('0)
  );

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // A read returns the word last written to its slot two cycles after the
  // request, and the port then holds that word until the next read's word
  // is due. Slots never written since reset are not checked.
  logic  [Cfg.NumOrders-1:0] written_q;
  slot_t [Cfg.NumOrders-1:0] shadow_q;
  logic  [              1:0] read_q;
  logic  [              1:0] known_q;
  slot_t [              1:0] expected_q;
  slot_t                     last_rdata_q;
  logic                      started_q;
  logic                      read_ok;
  logic                      hold_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      read_q    <= '0;
      known_q   <= '0;
      started_q <= 1'b0;
    end else begin
      if (request && write_i) begin
        written_q[address_i] <= 1'b1;
      end
      read_q    <= {read_q[0], request & ~write_i};
      known_q   <= {known_q[0], written_q[address_i]};
      started_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (request && write_i) begin
      shadow_q[address_i] <= data_i;
    end
    expected_q   <= {expected_q[0], shadow_q[address_i]};
    last_rdata_q <= slot_t'(next_rdata);
  end

  assign read_ok = !(read_q[1] && known_q[1]) || slot_t'(next_rdata) == expected_q[1];
  assign hold_ok = !started_q || read_q[1] || slot_t'(next_rdata) == last_rdata_q;

`ifdef FORMAL
  `include "crl_formal_reset.svh"

  always_comb begin
    if (rst_ni) begin
      a_read_data : assert (read_ok);
      a_read_held : assert (hold_ok);
    end
  end

  always_comb begin
    c_read_after_write : cover (rst_ni && read_q[1] && known_q[1]);
    c_held : cover (rst_ni && started_q && !read_q[1] && known_q[1] && read_q[0]);
  end
`else
  a_read_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_ok);
  a_read_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_ok);
`endif

endmodule
