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
  localparam int unsigned InstBits = inst_w(Cfg);
  localparam int unsigned ListReadLatency = 2;

  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [SessionBits-1:0] session_t;
  typedef logic [InstBits-1:0] inst_t;

  // A next link and the list head carry the instrument of the order they
  // point to, so a mass cancel of one instrument skips the others while it
  // walks the list.
  typedef struct packed {
    logic  valid;
    slot_t slot;
    inst_t instrument;
  } link_t;

  // The list head keeps a prev entry with first set, so an unlink knows
  // from the entry alone whether it has a predecessor to rewrite.
  typedef struct packed {
    logic  linked;
    logic  first;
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
    StStart,
    StWait,
    StData,
    StWrite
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
  task_t first_task;

  logic  unused_inputs;
  assign unused_inputs          = ^{retire_i, head_index_i, next_index_i};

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
  // Walker phase
  // --------------------------------------------------------------------------

  // The walker reads only in every other cycle, and a list pass keeps its
  // reads and next-link writes to the cycles between. The phase is taken
  // again from each head read of the walker, so the two sides cannot drift.
  logic walker_cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walker_cycle_q <= 1'b0;
    end else begin
      walker_cycle_q <= head_read_i ? 1'b0 : !walker_cycle_q;
    end
  end

  // --------------------------------------------------------------------------
  // Task sequencer
  // --------------------------------------------------------------------------

  state_e state_q;
  task_t  current_q;
  task_t  pending_q;
  logic   pending_valid_q;
  logic   contra_linked_q;
  logic   linked_rdata;
  logic   issue;
  logic   contra_pass;
  logic   accept;

  assign issue = (state_q == StStart) && !walker_cycle_q && !head_read_i && !next_read_i;
  assign contra_pass = (state_q == StWrite) && pending_valid_q && contra_linked_q;
  assign retire_ready_o = !walk_i && ((state_q == StIdle) || (state_q == StWrite && !contra_pass));
  assign accept = retire_valid_i && retire_ready_o && (order_task_valid || contra_task_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= StIdle;
      pending_valid_q <= 1'b0;
      contra_linked_q <= 1'b0;
    end else begin
      unique case (state_q)
        StIdle:  if (accept) state_q <= StStart;
        StStart: if (issue) state_q <= StWait;
        StWait:  state_q <= StData;
        StData:  state_q <= StWrite;
        StWrite: state_q <= (accept || contra_pass) ? StStart : StIdle;
        default: state_q <= StIdle;
      endcase

      if (accept) begin
        pending_valid_q <= order_task_valid && contra_task_valid;
      end else if (state_q == StWrite) begin
        pending_valid_q <= 1'b0;
      end

      if (state_q == StData) begin
        contra_linked_q <= linked_rdata;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      current_q <= first_task;
      pending_q <= contra_task;
    end else if (contra_pass) begin
      current_q <= pending_q;
    end
  end

  // --------------------------------------------------------------------------
  // List RAMs
  // --------------------------------------------------------------------------

  slot_t    current_slot;
  slot_t    pending_slot;
  logic     head_req;
  logic     head_we;
  session_t head_addr;
  list_t    head_wdata;
  list_t    head_rdata;
  logic     next_req;
  logic     next_we;
  slot_t    next_addr;
  link_t    next_wdata;
  link_t    next_rdata;
  logic     prev_req;
  logic     prev_we;
  slot_t    prev_addr;
  back_t    prev_wdata;
  back_t    prev_rdata;
  logic     linked_req;
  logic     linked_we;
  slot_t    linked_addr;
  logic     linked_wdata;

  list_t    list_d;
  list_t    list_q;
  logic     list_write_q;
  logic     unlink_q;
  logic     list_empty;
  logic     unlink;

  assign current_slot = slot_t'(current_q.id[IdSlotBits-1:0]);
  assign pending_slot = slot_t'(pending_q.id[IdSlotBits-1:0]);
  assign list_empty   = head_rdata.count == '0;
  assign unlink       = !current_q.link && prev_rdata.linked;

  // New list row, written one cycle after the read data arrives
  always_comb begin
    list_d = head_rdata;
    if (current_q.link) begin
      list_d.head            = list_empty ? current_slot : head_rdata.head;
      list_d.head_instrument = list_empty ? current_q.instrument : head_rdata.head_instrument;
      list_d.tail            = current_slot;
      list_d.count           = head_rdata.count + 1'b1;
    end else begin
      list_d.head = prev_rdata.first ? next_rdata.slot : head_rdata.head;
      list_d.head_instrument = prev_rdata.first ? next_rdata.instrument :
                                                  head_rdata.head_instrument;
      list_d.tail = next_rdata.valid ? head_rdata.tail : prev_rdata.slot;
      list_d.count = head_rdata.count - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_write_q <= 1'b0;
      unlink_q     <= 1'b0;
    end else if (state_q == StData) begin
      list_write_q <= current_q.link || unlink;
      unlink_q     <= unlink;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StData) begin
      list_q <= list_d;
    end
  end

  // Array requests
  always_comb begin
    head_req     = 1'b0;
    head_we      = 1'b0;
    head_addr    = current_q.session;
    head_wdata   = list_q;
    next_req     = 1'b0;
    next_we      = 1'b0;
    next_addr    = current_slot;
    next_wdata   = '0;
    prev_req     = 1'b0;
    prev_we      = 1'b0;
    prev_addr    = current_slot;
    prev_wdata   = '0;
    linked_req   = 1'b0;
    linked_we    = 1'b0;
    linked_addr  = current_slot;
    linked_wdata = current_q.link;

    if (walk_i) begin
      head_req    = 32'(walk_index_i) < Cfg.NumSessions;
      head_we     = 1'b1;
      head_addr   = session_t'(walk_index_i);
      head_wdata  = '0;
      prev_req    = 32'(walk_index_i) < Cfg.NumOrders;
      prev_we     = 1'b1;
      prev_addr   = slot_t'(walk_index_i);
      linked_req  = prev_req;
      linked_we   = 1'b1;
      linked_addr = slot_t'(walk_index_i);
    end else begin
      unique case (state_q)
        // Reads, and the empty next link of a new tail
        StStart: begin
          if (issue) begin
            head_req    = 1'b1;
            next_req    = 1'b1;
            next_we     = current_q.link;
            prev_req    = 1'b1;
            linked_req  = pending_valid_q;
            linked_addr = pending_slot;
          end
        end

        // Neighbour links, addressed straight from the read data registers
        StData: begin
          if (current_q.link) begin
            next_req   = !list_empty;
            next_we    = 1'b1;
            next_addr  = head_rdata.tail;
            next_wdata = '{valid: 1'b1, slot: current_slot, instrument: current_q.instrument};
            prev_req   = 1'b1;
            prev_we    = 1'b1;
            prev_wdata = '{linked: 1'b1, first: list_empty, slot: head_rdata.tail};
          end else if (prev_rdata.linked) begin
            next_req   = !prev_rdata.first;
            next_we    = 1'b1;
            next_addr  = prev_rdata.slot;
            next_wdata = next_rdata;
            prev_req   = next_rdata.valid;
            prev_we    = 1'b1;
            prev_addr  = next_rdata.slot;
            prev_wdata = prev_rdata;
          end
        end

        // List row, own prev entry and linked flag
        StWrite: begin
          head_req   = list_write_q;
          head_we    = 1'b1;
          prev_req   = unlink_q;
          prev_we    = 1'b1;
          linked_req = list_write_q;
          linked_we  = 1'b1;
        end

        default: ;
      endcase
    end

    // Walker reads
    if (head_read_i) begin
      head_req  = 1'b1;
      head_we   = 1'b0;
      head_addr = session_t'(head_index_i);
    end
    if (next_read_i) begin
      next_req  = 1'b1;
      next_we   = 1'b0;
      next_addr = slot_t'(next_index_i);
    end
  end

  crl_ram_1rw #(
      .Depth      (Cfg.NumSessions),
      .Width      ($bits(list_t)),
      .ReadLatency(ListReadLatency)
  ) u_head_ram (
      .clk_i  (clk_i),
      .req_i  (head_req),
      .we_i   (head_we),
      .addr_i (head_addr),
      .wdata_i(head_wdata),
      .rdata_o(head_rdata)
  );

  crl_ram_1rw #(
      .Depth      (Cfg.NumOrders),
      .Width      ($bits(link_t)),
      .ReadLatency(ListReadLatency)
  ) u_next_ram (
      .clk_i  (clk_i),
      .req_i  (next_req),
      .we_i   (next_we),
      .addr_i (next_addr),
      .wdata_i(next_wdata),
      .rdata_o(next_rdata)
  );

  crl_ram_1rw #(
      .Depth      (Cfg.NumOrders),
      .Width      ($bits(back_t)),
      .ReadLatency(ListReadLatency)
  ) u_prev_ram (
      .clk_i  (clk_i),
      .req_i  (prev_req),
      .we_i   (prev_we),
      .addr_i (prev_addr),
      .wdata_i(prev_wdata),
      .rdata_o(prev_rdata)
  );

  // A contra that left the book in the fill that freed it was never linked,
  // so its slot goes back without a list pass of its own.
  crl_ram_1rw #(
      .Depth      (Cfg.NumOrders),
      .Width      (1),
      .ReadLatency(ListReadLatency)
  ) u_linked_ram (
      .clk_i  (clk_i),
      .req_i  (linked_req),
      .we_i   (linked_we),
      .addr_i (linked_addr),
      .wdata_i(linked_wdata),
      .rdata_o(linked_rdata)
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
  // a contra that was never linked in the last cycle of that pass.
  assign return_valid_o = ((state_q == StData) && !current_q.link) ||
                          ((state_q == StWrite) && pending_valid_q && !contra_linked_q);
  assign return_id_o = (state_q == StWrite) ? pending_q.id : current_q.id;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_link_not_linked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StData && current_q.link |-> !prev_rdata.linked);

  a_count_nonzero_on_unlink :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StData && unlink |-> !list_empty);

  a_first_is_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StData && unlink |-> prev_rdata.first == (head_rdata.head == current_slot));

  a_last_is_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StData && unlink |-> !next_rdata.valid == (head_rdata.tail == current_slot));

  a_no_walk_read_during_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_i |-> !(head_read_i || next_read_i));

  // The walker reads the list head only after the pool has finished every
  // older beat, which its settle time must cover.
  a_walk_head_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_read_i |-> state_q == StIdle);

  a_walk_next_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      next_read_i |-> walker_cycle_q && state_q != StData);

  a_contra_pass_unlinks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) contra_pass |-> !pending_q.link);
`endif

endmodule
