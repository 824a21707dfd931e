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
    output logic [   crl_pkg::InstW-1:0] head_instrument_o,
    input  logic                         next_read_i,
    input  logic [   crl_pkg::SlotW-1:0] next_index_i,
    output logic                         next_valid_o,
    output logic [   crl_pkg::SlotW-1:0] next_o,
    output logic [   crl_pkg::InstW-1:0] next_instrument_o,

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

  localparam int unsigned InstBits = inst_w(Cfg);

  typedef logic [InstBits-1:0] inst_t;

  // A next link and the list head carry the instrument of the order they
  // point to, so a mass cancel of one instrument skips the others while it
  // walks the list.
  typedef struct packed {
    logic  valid;
    slot_t slot;
    inst_t instrument;
  } link_t;

  typedef struct packed {
    logic  valid;
    slot_t slot;
  } back_t;

  typedef struct packed {
    slot_t             head;
    inst_t             head_instrument;
    slot_t             tail;
    logic [SlotBits:0] count;
  } list_t;

  typedef enum logic [2:0] {
    StIdle,
    StRead,
    StWriteLists,
    StWriteSelf
  } state_e;

  typedef struct packed {
    logic                link;
    logic [OrderIdW-1:0] id;
    session_t            session;
    inst_t               instrument;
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

  assign first_task             = order_task_valid ? order_task : contra_task;

  assign order_task_valid       = retire_i.result.pool_op != PoolNone;
  assign contra_task_valid      = retire_i.result.free_contra;

  assign order_task.link        = retire_i.result.pool_op == PoolLink;
  assign order_task.id          = retire_i.result.order_id;
  assign order_task.session     = session_t'(retire_i.result.order_session);
  assign order_task.instrument  = inst_t'(retire_i.result.instrument);
  assign contra_task.link       = 1'b0;
  assign contra_task.id         = retire_i.result.contra_id;
  assign contra_task.session    = session_t'(retire_i.result.contra_session);
  assign contra_task.instrument = inst_t'(retire_i.result.instrument);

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
  logic   pending_short_q;
  logic   fresh_q;
  logic   linked_rdata;
  logic   stall;
  logic   accept;

  // The last step of an unlink writes only the prev RAM, which the walk never
  // reads, so a walk read holds every other step only.
  assign stall = (head_read_i | next_read_i) && !(state_q == StWriteSelf && !current_q.link);
  assign retire_ready_o = (state_q == StIdle) && !walk_i && !stall;
  assign accept = retire_valid_i && retire_ready_o && (order_task_valid || contra_task_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= StIdle;
      pending_valid_q <= 1'b0;
      pending_short_q <= 1'b0;
    end else begin
      // A contra order that never rested is on no list: its slot goes back
      // without a pass of its own.
      if (fresh_q && pending_valid_q && !linked_rdata) begin
        pending_valid_q <= 1'b0;
        pending_short_q <= 1'b1;
      end
      if (!stall) begin
        unique case (state_q)
          StIdle: begin
            if (accept) begin
              state_q         <= StWriteLists;
              pending_valid_q <= order_task_valid && contra_task_valid;
            end
          end
          StRead:       state_q <= StWriteLists;
          StWriteLists: state_q <= StWriteSelf;
          StWriteSelf: begin
            state_q         <= pending_valid_q ? StRead : StIdle;
            pending_valid_q <= 1'b0;
            pending_short_q <= 1'b0;
          end
          default:      state_q <= StIdle;
        endcase
      end
    end
  end

  // The first cycle of a list pass takes the read data straight from the
  // RAMs and keeps a copy, because a walk read may hold the pass after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b0;
    end else begin
      fresh_q <= (accept || (state_q == StRead && !stall));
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
  back_t prev_wdata;
  back_t prev_rdata;

  list_t list_q;
  link_t self_next_q;
  back_t self_prev_q;
  list_t list_v;
  link_t self_next_v;
  back_t self_prev_v;
  logic is_head;
  logic is_tail;

  assign current_slot = slot_t'(current_q.id[IdSlotBits-1:0]);
  assign list_v       = fresh_q ? head_rdata : list_q;
  assign self_next_v  = fresh_q ? next_rdata : self_next_q;
  assign self_prev_v  = fresh_q ? prev_rdata : self_prev_q;
  assign is_head      = list_v.head == current_slot;
  assign is_tail      = !self_next_v.valid;

  always_ff @(posedge clk_i) begin
    if (fresh_q) begin
      list_q      <= head_rdata;
      self_next_q <= next_rdata;
      self_prev_q <= prev_rdata;
    end
  end

  always_comb begin
    head_req   = 1'b0;
    head_we    = 1'b0;
    head_addr  = current_q.session;
    head_wdata = list_v;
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
    end else if (!stall) begin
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
            head_req = 1'b1;
            head_we = 1'b1;
            head_wdata.head = (list_v.count == '0) ? current_slot : list_v.head;
            head_wdata.head_instrument = (list_v.count == '0) ? current_q.instrument :
                                         list_v.head_instrument;
            head_wdata.tail = current_slot;
            head_wdata.count = list_v.count + 1'b1;
            next_req = 1'b1;
            next_we = 1'b1;
            next_wdata = '0;
            prev_req = 1'b1;
            prev_we = 1'b1;
            prev_wdata = '{valid: 1'b1, slot: list_v.tail};
          end else if (self_prev_v.valid) begin
            // Unlink: list row, predecessor's next, successor's prev
            head_req                   = 1'b1;
            head_we                    = 1'b1;
            head_wdata.head            = is_head ? self_next_v.slot : list_v.head;
            head_wdata.head_instrument = is_head ? self_next_v.instrument : list_v.head_instrument;
            head_wdata.tail            = is_tail ? self_prev_v.slot : list_v.tail;
            head_wdata.count           = list_v.count - 1'b1;
            next_req                   = !is_head;
            next_we                    = 1'b1;
            next_addr                  = self_prev_v.slot;
            next_wdata                 = self_next_v;
            prev_req                   = !is_tail;
            prev_we                    = 1'b1;
            prev_addr                  = self_next_v.slot;
            prev_wdata                 = '{valid: 1'b1, slot: self_prev_v.slot};
          end
        end

        StWriteSelf: begin
          if (current_q.link) begin
            next_req   = list_q.count != '0;
            next_we    = 1'b1;
            next_addr  = list_q.tail;
            next_wdata = '{valid: 1'b1, slot: current_slot, instrument: current_q.instrument};
          end else begin
            prev_req   = self_prev_q.valid;
            prev_we    = 1'b1;
            prev_wdata = '0;
          end
        end

        default: ;
      endcase
    end

    // Walk reads take the head and next RAMs
    if (!walk_i && (head_read_i || next_read_i)) begin
      head_req  = head_read_i;
      head_we   = 1'b0;
      head_addr = session_t'(head_index_i);
      next_req  = next_read_i;
      next_we   = 1'b0;
      next_addr = slot_t'(next_index_i);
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
      .Width($bits(back_t))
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

  assign head_valid_o = head_rdata.count != '0;
  assign head_o = SlotW'(head_rdata.head);
  assign head_instrument_o = InstW'(head_rdata.head_instrument);
  assign next_valid_o = next_rdata.valid;
  assign next_o = SlotW'(next_rdata.slot);
  assign next_instrument_o = InstW'(next_rdata.instrument);

  // Slots go back in record order: the order's slot in its list pass, then
  // a contra that never rested in the last cycle of that pass.
  assign return_valid_o = !stall && (((state_q == StWriteLists) && !current_q.link) ||
                                     ((state_q == StWriteSelf) && pending_short_q));
  assign return_id_o = (state_q == StWriteSelf) ? pending_q.id : current_q.id;

  // --------------------------------------------------------------------------
  // Linked flag of every slot
  // --------------------------------------------------------------------------

  logic  linked_req;
  logic  linked_we;
  slot_t linked_addr;
  logic  linked_wdata;

  always_comb begin
    linked_req   = 1'b0;
    linked_we    = 1'b0;
    linked_addr  = slot_t'(contra_task.id[IdSlotBits-1:0]);
    linked_wdata = 1'b0;
    if (walk_i) begin
      linked_req  = 32'(walk_index_i) < Cfg.NumOrders;
      linked_we   = 1'b1;
      linked_addr = slot_t'(walk_index_i);
    end else if (accept && order_task_valid && contra_task_valid) begin
      linked_req = 1'b1;
    end else if (state_q == StWriteSelf && !stall && (current_q.link || self_prev_q.valid)) begin
      linked_req   = 1'b1;
      linked_we    = 1'b1;
      linked_addr  = current_slot;
      linked_wdata = current_q.link;
    end
  end

  crl_ram_1rw #(
      .Depth(Cfg.NumOrders),
      .Width(1)
  ) u_linked_ram (
      .clk_i  (clk_i),
      .req_i  (linked_req),
      .we_i   (linked_we),
      .addr_i (linked_addr),
      .wdata_i(linked_wdata),
      .rdata_o(linked_rdata)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_link_not_linked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StWriteLists && !stall && current_q.link |-> !self_prev_v.valid);

  a_count_nonzero_on_unlink :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StWriteLists && !stall && !current_q.link && self_prev_v.valid
      |-> list_v.count != '0);

  a_no_walk_read_during_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_i |-> !(head_read_i || next_read_i));
`endif

endmodule
