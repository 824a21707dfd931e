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
  // walks the list. A clear valid bit marks the tail, and a set first bit
  // the head, so an unlink needs no compare against the list row.
  typedef struct packed {
    logic  valid;
    slot_t slot;
    inst_t instrument;
  } link_t;

  typedef struct packed {
    logic  first;
    slot_t slot;
  } back_t;

  typedef struct packed {
    slot_t             head;
    inst_t             head_instrument;
    slot_t             tail;
    logic [SlotBits:0] count;
  } list_t;

  // One list pass. A probing pass unlinks a resting order and reads the
  // linked flag of its beat's aggressor instead of its own.
  typedef struct packed {
    logic                valid;
    logic                link;
    logic                probe;
    logic                contra;
    logic [OrderIdW-1:0] id;
    session_t            session;
    inst_t               instrument;
    logic [OrderIdW-1:0] contra_id;
    session_t            contra_session;
  } pass_t;

  // --------------------------------------------------------------------------
  // Beat decode
  // --------------------------------------------------------------------------

  logic  order_valid;
  logic  contra_valid;
  logic  probe;
  pass_t order_pass;
  pass_t contra_task;
  pass_t first_task;
  logic  second_valid;
  logic  beat_tasks;

  logic  unused_inputs;
  assign unused_inputs = ^{retire_i, head_index_i, next_index_i};

  assign order_valid   = retire_i.result.pool_op != PoolNone;
  assign contra_valid  = retire_i.result.free_contra;
  assign probe         = order_valid && contra_valid && retire_i.result.pool_op == PoolUnlinkFree;

  always_comb begin
    order_pass                = '0;
    order_pass.valid          = 1'b1;
    order_pass.link           = retire_i.result.pool_op == PoolLink;
    order_pass.probe          = probe;
    order_pass.id             = retire_i.result.order_id;
    order_pass.session        = session_t'(retire_i.result.order_session);
    order_pass.instrument     = inst_t'(retire_i.result.instrument);
    order_pass.contra_id      = retire_i.result.contra_id;
    order_pass.contra_session = session_t'(retire_i.result.contra_session);

    contra_task               = '0;
    contra_task.valid         = 1'b1;
    contra_task.contra        = 1'b1;
    contra_task.id            = retire_i.result.contra_id;
    contra_task.session       = session_t'(retire_i.result.contra_session);
    contra_task.instrument    = inst_t'(retire_i.result.instrument);
  end

  assign first_task   = order_valid ? order_pass : contra_task;
  assign second_valid = order_valid && contra_valid && !probe;
  assign beat_tasks   = order_valid || contra_valid;

  // --------------------------------------------------------------------------
  // Task queue
  // --------------------------------------------------------------------------

  localparam int unsigned QueueDepth = 3;

  pass_t [QueueDepth-1:0] task_q;
  pass_t [QueueDepth-1:0] task_d;
  logic  [           1:0] count_q;
  logic  [           1:0] count_d;
  logic  [           1:0] entries_q;
  logic  [           1:0] entries_d;
  logic                   reserved;
  logic                   pop;
  logic                   accept;

  // A probing task holds a second entry for its aggressor until the probe's
  // c2 decides whether that aggressor needs a pass of its own. A beat is
  // taken only while at most one entry is held, so both its tasks fit.
  assign retire_ready_o = !walk_i && (32'(entries_q) + 32'(reserved) <= 1);
  assign accept         = retire_valid_i && retire_ready_o && beat_tasks;

  always_comb begin
    task_d    = task_q;
    count_d   = count_q;
    entries_d = entries_q;
    if (pop) begin
      for (int index = 0; index < QueueDepth - 1; index++) begin
        task_d[index] = task_q[index+1];
      end
      task_d[QueueDepth-1] = '0;
      count_d              = count_q - 2'd1;
      entries_d            = entries_q - (task_q[0].probe ? 2'd2 : 2'd1);
    end
    if (accept) begin
      task_d[count_d] = first_task;
      if (second_valid) begin
        task_d[count_d+2'd1] = contra_task;
      end
      count_d   = count_d + 2'd1 + 2'(second_valid);
      entries_d = entries_d + 2'd1 + 2'(second_valid || probe);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      task_q    <= '0;
      count_q   <= '0;
      entries_q <= '0;
    end else begin
      task_q    <= task_d;
      count_q   <= count_d;
      entries_q <= entries_d;
    end
  end

  // --------------------------------------------------------------------------
  // Walker phase
  // --------------------------------------------------------------------------

  // The walker reads in even cycles from its head read and the pool's passes
  // of a walk take the odd ones. The walk ends when a walker read returns
  // the end of the list.
  logic        walker_cycle_q;
  logic        walk_active_q;
  logic  [1:0] walker_age_q;
  logic  [1:0] walker_head_age_q;
  logic        walk_end;
  list_t       head_rdata;
  link_t       next_rdata;

  assign walk_end = walker_age_q[1] &&
                    (walker_head_age_q[1] ? head_rdata.count == '0 : !next_rdata.valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walker_cycle_q    <= 1'b0;
      walk_active_q     <= 1'b0;
      walker_age_q      <= '0;
      walker_head_age_q <= '0;
    end else begin
      walker_cycle_q    <= head_read_i ? 1'b0 : !walker_cycle_q;
      walker_age_q      <= {walker_age_q[0], head_read_i || next_read_i};
      walker_head_age_q <= {walker_head_age_q[0], head_read_i};
      if (head_read_i) begin
        walk_active_q <= 1'b1;
      end else if (walk_end) begin
        walk_active_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Pass issue
  // --------------------------------------------------------------------------

  // The pass chosen here does its reads in the next cycle (c0) and its
  // writes two cycles after that (c2). A pass two cycles behind would read
  // in that c2, a pass behind a probe would push its slot in the probe's c3,
  // and a walk leaves the pool its own cycles only.
  pass_t p0_q;
  pass_t p1_q;
  pass_t p2_q;
  pass_t contra_hold_q;
  pass_t contra_found;
  logic  contra_linked;
  logic  allowed;
  logic  issue_contra_hold;
  logic  issue_contra_found;
  pass_t p0_d;

  // The contra flag only marks a pass for the testbench
  logic  unused_contra_flag;
  assign unused_contra_flag = p2_q.contra;

  assign reserved = (p0_q.valid && p0_q.probe) || (p1_q.valid && p1_q.probe) || contra_hold_q.valid;

  assign allowed = !walk_i && !p1_q.valid && !(p0_q.valid && p0_q.probe) &&
                   !(walk_active_q && !head_read_i && !walker_cycle_q);

  always_comb begin
    contra_found            = '0;
    contra_found.valid      = contra_linked;
    contra_found.contra     = 1'b1;
    contra_found.id         = p2_q.contra_id;
    contra_found.session    = p2_q.contra_session;
    contra_found.instrument = p2_q.instrument;
  end

  assign issue_contra_hold = allowed && contra_hold_q.valid;
  assign issue_contra_found = allowed && !contra_hold_q.valid && contra_found.valid;
  assign pop = allowed && !contra_hold_q.valid && !contra_found.valid && count_q != 2'd0;

  always_comb begin
    p0_d = '0;
    if (issue_contra_hold) begin
      p0_d = contra_hold_q;
    end else if (issue_contra_found) begin
      p0_d = contra_found;
    end else if (pop) begin
      p0_d = task_q[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p0_q          <= '0;
      p1_q          <= '0;
      p2_q          <= '0;
      contra_hold_q <= '0;
    end else begin
      p0_q <= p0_d;
      p1_q <= p0_q;
      p2_q <= p1_q;
      if (issue_contra_hold) begin
        contra_hold_q <= '0;
      end else if (contra_found.valid && !issue_contra_found) begin
        contra_hold_q <= contra_found;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Pass data at c2 with bypass
  // --------------------------------------------------------------------------

  // The only older pass that writes after a pass has read is the one issued
  // one cycle before it. Its writes are compared at c1 and taken at c2.
  back_t prev_rdata;
  logic  linked_rdata;
  logic  list_hit_q;
  logic  next_hit_q;
  logic  prev_hit_q;
  logic  linked_hit_q;
  list_t list_bypass_q;
  link_t next_bypass_q;
  back_t prev_bypass_q;
  logic  linked_bypass_q;
  list_t list_v;
  link_t next_v;
  back_t prev_v;
  logic  linked_v;

  assign list_v   = list_hit_q ? list_bypass_q : head_rdata;
  assign next_v   = next_hit_q ? next_bypass_q : next_rdata;
  assign prev_v   = prev_hit_q ? prev_bypass_q : prev_rdata;
  assign linked_v = linked_hit_q ? linked_bypass_q : linked_rdata;

  // --------------------------------------------------------------------------
  // Writes at c2
  // --------------------------------------------------------------------------

  slot_t pass_slot;
  logic  self_linked;
  logic  first;
  logic  last;
  logic  empty;
  logic  list_we;
  list_t list_wdata;
  logic  next_we;
  slot_t next_waddr;
  link_t next_wdata;
  logic  prev_we;
  slot_t prev_waddr;
  back_t prev_wdata;
  logic  linked_we;
  logic  linked_wdata;

  assign pass_slot   = slot_t'(p2_q.id[IdSlotBits-1:0]);
  assign self_linked = p2_q.probe || linked_v;
  assign first       = prev_v.first;
  assign last        = !next_v.valid;
  assign empty       = list_v.count == '0;

  always_comb begin
    list_we       = 1'b0;
    list_wdata    = list_v;
    next_we       = 1'b0;
    next_waddr    = prev_v.slot;
    next_wdata    = next_v;
    prev_we       = 1'b0;
    prev_waddr    = next_v.slot;
    prev_wdata    = prev_v;
    linked_we     = 1'b0;
    linked_wdata  = 1'b0;
    contra_linked = 1'b0;

    if (p2_q.valid && p2_q.link) begin
      // Append as the new tail
      list_we                    = 1'b1;
      list_wdata.head            = empty ? pass_slot : list_v.head;
      list_wdata.head_instrument = empty ? p2_q.instrument : list_v.head_instrument;
      list_wdata.tail            = pass_slot;
      list_wdata.count           = list_v.count + 1'b1;
      next_we                    = !empty;
      next_waddr                 = list_v.tail;
      next_wdata                 = '{valid: 1'b1, slot: pass_slot, instrument: p2_q.instrument};
      prev_we                    = 1'b1;
      prev_waddr                 = pass_slot;
      prev_wdata                 = '{first: empty, slot: list_v.tail};
      linked_we                  = 1'b1;
      linked_wdata               = 1'b1;
    end else if (p2_q.valid) begin
      // Unlink: list row, predecessor's next, successor's prev
      contra_linked              = p2_q.probe && linked_v;
      list_we                    = self_linked;
      list_wdata.head            = first ? next_v.slot : list_v.head;
      list_wdata.head_instrument = first ? next_v.instrument : list_v.head_instrument;
      list_wdata.tail            = last ? prev_v.slot : list_v.tail;
      list_wdata.count           = list_v.count - 1'b1;
      next_we                    = self_linked && !first;
      prev_we                    = self_linked && !last;
      linked_we                  = self_linked;
    end
  end

  // Hits for the pass one cycle behind, at its c1
  slot_t behind_slot;
  slot_t behind_linked_slot;

  assign behind_slot        = slot_t'(p1_q.id[IdSlotBits-1:0]);
  assign behind_linked_slot = p1_q.probe ? slot_t'(p1_q.contra_id[IdSlotBits-1:0]) : behind_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_hit_q   <= 1'b0;
      next_hit_q   <= 1'b0;
      prev_hit_q   <= 1'b0;
      linked_hit_q <= 1'b0;
    end else begin
      list_hit_q   <= p1_q.valid && list_we && p1_q.session == p2_q.session;
      next_hit_q   <= p1_q.valid && !p1_q.link && next_we && next_waddr == behind_slot;
      prev_hit_q   <= p1_q.valid && !p1_q.link && prev_we && prev_waddr == behind_slot;
      linked_hit_q <= p1_q.valid && linked_we && pass_slot == behind_linked_slot;
    end
  end

  always_ff @(posedge clk_i) begin
    list_bypass_q   <= list_wdata;
    next_bypass_q   <= next_wdata;
    prev_bypass_q   <= prev_wdata;
    linked_bypass_q <= linked_wdata;
  end

  // --------------------------------------------------------------------------
  // List RAMs
  // --------------------------------------------------------------------------

  slot_t    p0_slot;
  logic     head_req;
  logic     head_we;
  session_t head_addr;
  list_t    head_wdata;
  logic     next_req;
  logic     next_we_port;
  slot_t    next_addr;
  link_t    next_wdata_port;
  logic     prev_req;
  logic     prev_we_port;
  slot_t    prev_addr;
  back_t    prev_wdata_port;
  logic     linked_req;
  logic     linked_we_port;
  slot_t    linked_addr;
  logic     linked_wdata_port;

  assign p0_slot = slot_t'(p0_q.id[IdSlotBits-1:0]);

  // Every port has one owner per cycle by the schedule: the walker in its
  // cycles, a pass at c2, then a pass at c0.
  always_comb begin
    head_req          = 1'b0;
    head_we           = 1'b0;
    head_addr         = p0_q.session;
    head_wdata        = list_wdata;
    next_req          = 1'b0;
    next_we_port      = 1'b0;
    next_addr         = p0_slot;
    next_wdata_port   = '0;
    prev_req          = 1'b0;
    prev_we_port      = 1'b0;
    prev_addr         = p0_slot;
    prev_wdata_port   = prev_wdata;
    linked_req        = 1'b0;
    linked_we_port    = 1'b0;
    linked_addr       = p0_q.probe ? slot_t'(p0_q.contra_id[IdSlotBits-1:0]) : p0_slot;
    linked_wdata_port = linked_wdata;

    if (walk_i) begin
      head_req          = 32'(walk_index_i) < Cfg.NumSessions;
      head_we           = 1'b1;
      head_addr         = session_t'(walk_index_i);
      head_wdata        = '0;
      prev_req          = 32'(walk_index_i) < Cfg.NumOrders;
      prev_we_port      = 1'b1;
      prev_addr         = slot_t'(walk_index_i);
      prev_wdata_port   = '0;
      linked_req        = prev_req;
      linked_we_port    = 1'b1;
      linked_addr       = slot_t'(walk_index_i);
      linked_wdata_port = 1'b0;
    end else begin
      if (head_read_i) begin
        head_req  = 1'b1;
        head_addr = session_t'(head_index_i);
      end else if (list_we) begin
        head_req  = 1'b1;
        head_we   = 1'b1;
        head_addr = p2_q.session;
      end else if (p0_q.valid) begin
        head_req = 1'b1;
      end

      if (next_read_i) begin
        next_req  = 1'b1;
        next_addr = slot_t'(next_index_i);
      end else if (next_we) begin
        next_req        = 1'b1;
        next_we_port    = 1'b1;
        next_addr       = next_waddr;
        next_wdata_port = next_wdata;
      end else if (p0_q.valid) begin
        // A link clears its own next entry, which makes it the tail
        next_req     = 1'b1;
        next_we_port = p0_q.link;
      end

      if (prev_we) begin
        prev_req     = 1'b1;
        prev_we_port = 1'b1;
        prev_addr    = prev_waddr;
      end else if (p0_q.valid && !p0_q.link) begin
        prev_req = 1'b1;
      end

      if (linked_we) begin
        linked_req     = 1'b1;
        linked_we_port = 1'b1;
        linked_addr    = pass_slot;
      end else if (p0_q.valid) begin
        linked_req = 1'b1;
      end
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
      .we_i   (next_we_port),
      .addr_i (next_addr),
      .wdata_i(next_wdata_port),
      .rdata_o(next_rdata)
  );

  crl_ram_1rw #(
      .Depth      (Cfg.NumOrders),
      .Width      ($bits(back_t)),
      .ReadLatency(ListReadLatency)
  ) u_prev_ram (
      .clk_i  (clk_i),
      .req_i  (prev_req),
      .we_i   (prev_we_port),
      .addr_i (prev_addr),
      .wdata_i(prev_wdata_port),
      .rdata_o(prev_rdata)
  );

  crl_ram_1rw #(
      .Depth      (Cfg.NumOrders),
      .Width      (1),
      .ReadLatency(ListReadLatency)
  ) u_linked_ram (
      .clk_i  (clk_i),
      .req_i  (linked_req),
      .we_i   (linked_we_port),
      .addr_i (linked_addr),
      .wdata_i(linked_wdata_port),
      .rdata_o(linked_rdata)
  );

  // --------------------------------------------------------------------------
  // Walk read data and slot return
  // --------------------------------------------------------------------------

  assign head_valid_o      = head_rdata.count != '0;
  assign head_o            = SlotW'(head_rdata.head);
  assign head_instrument_o = InstW'(head_rdata.head_instrument);
  assign next_valid_o      = next_rdata.valid;
  assign next_o            = SlotW'(next_rdata.slot);
  assign next_instrument_o = InstW'(next_rdata.instrument);

  // Slots go back in record order: an unlinked slot at its pass's c2, and
  // an aggressor that never rested at the c3 of the pass that probed it.
  logic                probe_return_q;
  logic [OrderIdW-1:0] probe_return_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_return_q <= 1'b0;
    end else begin
      probe_return_q <= p2_q.valid && p2_q.probe && !contra_linked;
    end
  end

  always_ff @(posedge clk_i) begin
    probe_return_id_q <= p2_q.contra_id;
  end

  assign return_valid_o = probe_return_q || (p2_q.valid && !p2_q.link);
  assign return_id_o    = probe_return_q ? probe_return_id_q : p2_q.id;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_head_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !walk_i |-> $onehot0(
      {head_read_i, list_we, p0_q.valid}
  ));

  a_next_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !walk_i |-> $onehot0(
      {next_read_i, next_we, p0_q.valid}
  ));

  a_prev_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !walk_i |-> $onehot0(
      {prev_we, p0_q.valid && !p0_q.link}
  ));

  a_linked_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !walk_i |-> $onehot0(
      {linked_we, p0_q.valid}
  ));

  a_one_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(probe_return_q && p2_q.valid && !p2_q.link));

  a_queue_entries :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(entries_q) + 32'(reserved) <= QueueDepth && count_q <= entries_q);

  a_walk_starts_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_read_i |-> !p0_q.valid && !p1_q.valid && !p2_q.valid && count_q == '0 &&
                      !contra_hold_q.valid && !probe_return_q);

  // The walker reads ahead of every pass of its walk, and older passes have
  // written before its head read, so no walker read may meet a next write of
  // a pass that was already in flight when the walker read.
  logic  [1:0] walker_read_q;
  slot_t [1:0] walker_read_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walker_read_q      <= '0;
      walker_read_slot_q <= '0;
    end else begin
      walker_read_q      <= {walker_read_q[0], next_read_i};
      walker_read_slot_q <= {walker_read_slot_q[0], slot_t'(next_index_i)};
    end
  end

  a_walker_read_not_rewritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      next_we |-> !(walker_read_q[0] && walker_read_slot_q[0] == next_waddr) &&
                  !(walker_read_q[1] && walker_read_slot_q[1] == next_waddr));

  a_walker_read_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      next_read_i |-> walk_active_q && walker_cycle_q);

  a_no_walk_read_during_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_i |-> !(head_read_i || next_read_i));

  a_link_not_linked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p2_q.valid && p2_q.link |-> !linked_v);

  a_count_nonzero_on_unlink :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p2_q.valid && !p2_q.link && self_linked |-> !empty);

  a_first_is_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p2_q.valid && !p2_q.link && self_linked |-> first == (list_v.head == pass_slot));

  a_last_is_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p2_q.valid && !p2_q.link && self_linked |-> last == (list_v.tail == pass_slot));

  // A probing pass takes its own order as linked, which holds for every
  // resting order
  logic linked_shadow[Cfg.NumOrders];

  always_ff @(posedge clk_i) begin
    if (linked_req && linked_we_port) begin
      linked_shadow[linked_addr] <= linked_wdata_port;
    end
  end

  // A single bit for the assertion, because Verilator samples a whole array
  // that an assertion indexes in every time step
  logic pass_linked;

  assign pass_linked = linked_shadow[pass_slot];

  a_probe_own_linked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p2_q.valid && p2_q.probe |-> pass_linked);
`endif

endmodule
