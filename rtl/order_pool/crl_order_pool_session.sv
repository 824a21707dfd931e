// ============================================================================
// crl_order_pool_session.sv
// Per-session order lists updated from the retire stream
// ============================================================================

module crl_order_pool_session #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // Initialization walk
    input logic                    walk_i,
    input logic [crl_pkg::SlotW:0] walk_index_i,

    // Reads for the mass cancel walk
    input  logic                         head_read_i,
    input  logic [crl_pkg::SessionW-1:0] head_index_i,
    output logic                         head_valid_o,
    output logic [   crl_pkg::SlotW-1:0] head_o,
    input  logic                         next_read_i,
    input  logic [   crl_pkg::SlotW-1:0] next_index_i,
    output logic                         next_valid_o,
    output logic [   crl_pkg::SlotW-1:0] next_o,

    // Retire stream
    input  logic                 retire_valid_i,
    output logic                 retire_ready_o,
    input  crl_pkg::crl_retire_t retire_i,

    // Slot return to the free FIFO
    output logic                         return_valid_o,
    output logic [crl_pkg::OrderIdW-1:0] return_id_o
);

  import crl_pkg::*;

  localparam int unsigned SlotBits = slot_w(Cfg);
  localparam int unsigned IdSlotBits = id_slot_w(Cfg);
  localparam int unsigned SessionBits = session_w(Cfg);

  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [SessionBits-1:0] session_t;

  typedef struct packed {
    logic  valid;
    slot_t slot;
  } link_t;

  typedef struct packed {
    slot_t             head;
    slot_t             tail;
    logic [SlotBits:0] count;
  } list_t;

  typedef enum logic [2:0] {
    StIdle,
    StRead,
    StLatch,
    StWriteLists,
    StWriteSelf
  } state_e;

  typedef struct packed {
    logic                link;
    logic [OrderIdW-1:0] id;
    session_t            session;
  } task_t;

  // --------------------------------------------------------------------------
  // Beat decode
  // --------------------------------------------------------------------------

  task_t order_task;
  task_t contra_task;
  logic  order_task_valid;
  logic  contra_task_valid;

  logic  unused_inputs;
  assign unused_inputs = ^{retire_i, head_index_i, next_index_i};

  task_t first_task;

  assign first_task          = order_task_valid ? order_task : contra_task;

  assign order_task_valid    = retire_i.result.pool_op != PoolNone;
  assign contra_task_valid   = retire_i.result.free_contra;

  assign order_task.link     = retire_i.result.pool_op == PoolLink;
  assign order_task.id       = retire_i.result.order_id;
  assign order_task.session  = session_t'(retire_i.result.order_session);
  assign contra_task.link    = 1'b0;
  assign contra_task.id      = retire_i.result.contra_id;
  assign contra_task.session = session_t'(retire_i.result.contra_session);

  // --------------------------------------------------------------------------
  // Task sequencer
  // --------------------------------------------------------------------------

  // The mass cancel walk reads the list RAMs with a fixed latency of one
  // cycle, so any cycle with a walk read holds the sequencer in place. The
  // latch step touches no RAM and always advances, so it never captures the
  // walk's read data.
  state_e state_q;
  task_t  current_q;
  task_t  pending_q;
  logic   pending_valid_q;
  logic   stall;
  logic   accept;

  assign stall = head_read_i | next_read_i;
  assign retire_ready_o = (state_q == StIdle) && !walk_i && !stall;
  assign accept = retire_valid_i && retire_ready_o && (order_task_valid || contra_task_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= StIdle;
      pending_valid_q <= 1'b0;
    end else if (state_q == StLatch) begin
      state_q <= StWriteLists;
    end else if (!stall) begin
      unique case (state_q)
        StIdle: begin
          if (accept) begin
            state_q         <= StLatch;
            pending_valid_q <= order_task_valid && contra_task_valid;
          end
        end
        StRead:       state_q <= StLatch;
        StWriteLists: state_q <= StWriteSelf;
        StWriteSelf: begin
          state_q         <= pending_valid_q ? StRead : StIdle;
          pending_valid_q <= 1'b0;
        end
        default:      state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept && !stall) begin
      current_q <= first_task;
      pending_q <= contra_task;
    end else if (state_q == StWriteSelf && pending_valid_q && !stall) begin
      current_q <= pending_q;
    end
  end

  // --------------------------------------------------------------------------
  // List RAMs
  // --------------------------------------------------------------------------

  slot_t current_slot;
  logic head_req;
  logic head_we;
  logic [SessionBits-1:0] head_addr;
  list_t head_wdata;
  list_t head_rdata;
  logic next_req;
  logic next_we;
  slot_t next_addr;
  link_t next_wdata;
  link_t next_rdata;
  logic prev_req;
  logic prev_we;
  slot_t prev_addr;
  link_t prev_wdata;
  link_t prev_rdata;

  list_t list_q;
  link_t self_next_q;
  link_t self_prev_q;
  logic is_head;
  logic is_tail;

  assign current_slot = slot_t'(current_q.id[IdSlotBits-1:0]);
  assign is_head      = list_q.head == current_slot;
  assign is_tail      = !self_next_q.valid;

  always_ff @(posedge clk_i) begin
    if (state_q == StLatch) begin
      list_q      <= head_rdata;
      self_next_q <= next_rdata;
      self_prev_q <= prev_rdata;
    end
  end

  always_comb begin
    head_req   = 1'b0;
    head_we    = 1'b0;
    head_addr  = current_q.session;
    head_wdata = list_q;
    next_req   = 1'b0;
    next_we    = 1'b0;
    next_addr  = current_slot;
    next_wdata = '0;
    prev_req   = 1'b0;
    prev_we    = 1'b0;
    prev_addr  = current_slot;
    prev_wdata = '0;

    if (walk_i) begin
      head_req   = 32'(walk_index_i) < Cfg.NumSessions;
      head_we    = 1'b1;
      head_addr  = session_t'(walk_index_i);
      head_wdata = '0;
      prev_req   = 32'(walk_index_i) < Cfg.NumOrders;
      prev_we    = 1'b1;
      prev_addr  = slot_t'(walk_index_i);
      prev_wdata = '0;
    end else if (head_read_i || next_read_i) begin
      head_req  = head_read_i;
      head_addr = session_t'(head_index_i);
      next_req  = next_read_i;
      next_addr = slot_t'(next_index_i);
    end else begin
      unique case (state_q)
        // The first task of a beat reads in the cycle the beat is taken
        StIdle: begin
          head_req  = accept;
          head_addr = first_task.session;
          next_req  = accept;
          next_addr = slot_t'(first_task.id[IdSlotBits-1:0]);
          prev_req  = accept;
          prev_addr = slot_t'(first_task.id[IdSlotBits-1:0]);
        end

        StRead: begin
          head_req = 1'b1;
          next_req = 1'b1;
          prev_req = 1'b1;
        end

        StWriteLists: begin
          if (current_q.link) begin
            // Append as the new tail
            head_req         = 1'b1;
            head_we          = 1'b1;
            head_wdata.head  = (list_q.count == '0) ? current_slot : list_q.head;
            head_wdata.tail  = current_slot;
            head_wdata.count = list_q.count + 1'b1;
            next_req         = 1'b1;
            next_we          = 1'b1;
            next_wdata       = '0;
            prev_req         = 1'b1;
            prev_we          = 1'b1;
            prev_wdata       = '{valid: 1'b1, slot: list_q.tail};
          end else if (self_prev_q.valid) begin
            // Unlink: list row, predecessor's next, successor's prev
            head_req         = 1'b1;
            head_we          = 1'b1;
            head_wdata.head  = is_head ? self_next_q.slot : list_q.head;
            head_wdata.tail  = is_tail ? self_prev_q.slot : list_q.tail;
            head_wdata.count = list_q.count - 1'b1;
            next_req         = !is_head;
            next_we          = 1'b1;
            next_addr        = self_prev_q.slot;
            next_wdata       = self_next_q;
            prev_req         = !is_tail;
            prev_we          = 1'b1;
            prev_addr        = self_next_q.slot;
            prev_wdata       = '{valid: 1'b1, slot: self_prev_q.slot};
          end
        end

        StWriteSelf: begin
          if (current_q.link) begin
            next_req   = list_q.count != '0;
            next_we    = 1'b1;
            next_addr  = list_q.tail;
            next_wdata = '{valid: 1'b1, slot: current_slot};
          end else begin
            prev_req   = self_prev_q.valid;
            prev_we    = 1'b1;
            prev_wdata = '0;
          end
        end

        default: ;
      endcase
    end
  end

  crl_ram_1rw #(
      .Depth(Cfg.NumSessions),
      .Width($bits(list_t))
  ) u_head_ram (
      .clk_i  (clk_i),
      .req_i  (head_req),
      .we_i   (head_we),
      .addr_i (head_addr),
      .wdata_i(head_wdata),
      .rdata_o(head_rdata)
  );

  crl_ram_1rw #(
      .Depth(Cfg.NumOrders),
      .Width($bits(link_t))
  ) u_next_ram (
      .clk_i  (clk_i),
      .req_i  (next_req),
      .we_i   (next_we),
      .addr_i (next_addr),
      .wdata_i(next_wdata),
      .rdata_o(next_rdata)
  );

  crl_ram_1rw #(
      .Depth(Cfg.NumOrders),
      .Width($bits(link_t))
  ) u_prev_ram (
      .clk_i  (clk_i),
      .req_i  (prev_req),
      .we_i   (prev_we),
      .addr_i (prev_addr),
      .wdata_i(prev_wdata),
      .rdata_o(prev_rdata)
  );

  // --------------------------------------------------------------------------
  // Walk read data and slot return
  // --------------------------------------------------------------------------

  assign head_valid_o   = head_rdata.count != '0;
  assign head_o         = SlotW'(head_rdata.head);
  assign next_valid_o   = next_rdata.valid;
  assign next_o         = SlotW'(next_rdata.slot);

  assign return_valid_o = (state_q == StWriteSelf) && !stall && !current_q.link;
  assign return_id_o    = current_q.id;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_link_not_linked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StWriteLists && !stall && current_q.link |-> !self_prev_q.valid);

  a_count_nonzero_on_unlink :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StWriteLists && !stall && !current_q.link && self_prev_q.valid
      |-> list_q.count != '0);

  a_no_walk_read_during_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_i |-> !(head_read_i || next_read_i));
`endif

endmodule
