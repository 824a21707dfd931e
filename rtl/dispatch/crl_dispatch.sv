// ============================================================================
// crl_dispatch.sv
// In-flight window and per-instrument hazard scoreboard
// ============================================================================

module crl_dispatch #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // Book messages from the front pipeline
    input  logic                   in_valid_i,
    output logic                   in_ready_o,
    input  crl_pkg::crl_book_msg_t in_msg_i,

    // Reorder buffer head and book pipeline state
    input logic [crl_pkg::RobW-1:0] rob_head_i,
    input logic                     book_idle_i,

    // Issue to the matching core
    output logic                issue_valid_o,
    input  logic                issue_ready_i,
    output crl_pkg::crl_issue_t issue_o,

    // Completion or park
    input logic                 finish_valid_i,
    input crl_pkg::crl_finish_t finish_i
);

  import crl_pkg::*;

  localparam int unsigned Entries = Cfg.MaxInFlight;
  localparam int unsigned IndexBits = rob_w(Cfg);
  localparam int unsigned RamDepth = (Entries < 2) ? 2 : Entries;
  localparam int unsigned RamAddrBits = $clog2(RamDepth);

  typedef logic [IndexBits-1:0] index_t;
  typedef logic [Entries-1:0] entry_mask_t;

  typedef enum logic [1:0] {
    EntryEmpty,
    EntryWaiting,
    EntryIssued,
    EntryParked
  } entry_state_e;

  // --------------------------------------------------------------------------
  // Window state
  // --------------------------------------------------------------------------

  entry_state_e [Entries-1:0] state_q;
  logic [Entries-1:0][InstW-1:0] instrument_q;
  entry_mask_t barrier_q;

  // Row i of older_q marks the entries that are older than entry i, and row i
  // of same_q those older entries on the same instrument. Rows are filled at
  // insert, which is always in sequence order, and a column is cleared when
  // its entry leaves the window.
  entry_mask_t [Entries-1:0] older_q;
  entry_mask_t [Entries-1:0] same_q;

  index_t insert_index;
  index_t finish_index;
  index_t head_index;
  entry_mask_t occupied;
  entry_mask_t leaving;
  entry_mask_t active;
  entry_mask_t barrier_pending;

  assign insert_index = index_t'(in_msg_i.rob_index);
  assign finish_index = index_t'(finish_i.rob_index);
  assign head_index   = index_t'(rob_head_i);

  assign in_ready_o   = 1'b1;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      occupied[entry] = state_q[entry] != EntryEmpty;
      active[entry] = (state_q[entry] == EntryIssued) | (state_q[entry] == EntryParked);
      leaving[entry] = finish_valid_i & ~finish_i.park & (finish_index == index_t'(entry));
      barrier_pending[entry] = occupied[entry] & barrier_q[entry];
    end
  end

  // --------------------------------------------------------------------------
  // Eligibility, registered
  // --------------------------------------------------------------------------

  entry_mask_t eligible_q;
  entry_mask_t resume_q;
  logic        pipe_quiet;

  assign pipe_quiet = book_idle_i & ~(|active);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible_q <= '0;
      resume_q   <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        eligible_q[entry] <= (state_q[entry] == EntryWaiting) & ~(|same_q[entry]) &
            ~(|(older_q[entry] & barrier_pending)) &
            (~barrier_q[entry] | (pipe_quiet & (head_index == index_t'(entry))));
        resume_q[entry] <= (state_q[entry] == EntryParked) & (head_index == index_t'(entry));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Oldest-first pick
  // --------------------------------------------------------------------------

  // The registered masks are one cycle old, so they are filtered again by the
  // current entry state. An entry that just issued or parked is dropped here.
  entry_mask_t eligible;
  entry_mask_t resumable;
  entry_mask_t pick;
  logic        pick_resume;
  logic        pick_any;
  index_t      pick_index;
  logic        output_free;
  logic        load;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      eligible[entry]  = eligible_q[entry] & (state_q[entry] == EntryWaiting);
      resumable[entry] = resume_q[entry] & (state_q[entry] == EntryParked);
    end

    pick_resume = |resumable;
    for (int entry = 0; entry < Entries; entry++) begin
      if (pick_resume) begin
        pick[entry] = resumable[entry];
      end else begin
        pick[entry] = eligible[entry] & ~(|(older_q[entry] & eligible));
      end
    end
    pick_any   = |pick;

    pick_index = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (pick[entry]) begin
        pick_index |= index_t'(entry);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Slot phase
  // --------------------------------------------------------------------------

  // The matching core takes an issue only in the first cycle of its 4-cycle
  // slot. The pick is made in the cycle before a slot, not at the previous
  // one, so a message whose instrument is freed during the slot still makes
  // the next slot. The phase is learned from the first accepted issue, and an
  // accept off the grid only delays the next pick.
  localparam int unsigned SlotCycles = 4;

  logic [1:0] since_accept_q;
  logic       phase_known_q;
  logic       accept_q;
  logic       offer_q;
  logic       slot_next;

  // The core's ready comes late through its slot choice, so it only sets
  // accept_q. The take is seen one cycle later, which is still two cycles
  // ahead of the pick for the next slot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q <= 1'b0;
    end else begin
      accept_q <= issue_valid_o & issue_ready_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_accept_q <= '0;
      phase_known_q  <= 1'b0;
    end else if (accept_q) begin
      since_accept_q <= 2'd2;
      phase_known_q  <= 1'b1;
    end else begin
      since_accept_q <= since_accept_q + 2'd1;
    end
  end

  assign slot_next   = ~accept_q & (~phase_known_q | (since_accept_q == 2'(SlotCycles - 1)));
  assign output_free = ~offer_q | accept_q;
  assign load        = pick_any & output_free & slot_next;

  // --------------------------------------------------------------------------
  // Entry state
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < Entries; entry++) begin
        state_q[entry] <= EntryEmpty;
      end
      instrument_q <= '0;
      barrier_q    <= '0;
      older_q      <= '0;
      same_q       <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        older_q[entry] <= older_q[entry] & ~leaving;
        same_q[entry]  <= same_q[entry] & ~leaving;
      end

      // Set from the one-hot pick, not through pick_index, to keep the
      // encoder and a decoder off the path into every entry.
      for (int entry = 0; entry < Entries; entry++) begin
        if (load && pick[entry]) begin
          state_q[entry] <= EntryIssued;
        end
      end

      if (finish_valid_i) begin
        state_q[finish_index] <= finish_i.park ? EntryParked : EntryEmpty;
      end

      if (in_valid_i) begin
        state_q[insert_index]      <= EntryWaiting;
        instrument_q[insert_index] <= in_msg_i.instrument;
        barrier_q[insert_index]    <= in_msg_i.barrier;
        for (int entry = 0; entry < Entries; entry++) begin
          older_q[insert_index][entry] <= occupied[entry] & ~leaving[entry];
          same_q[insert_index][entry] <= occupied[entry] & ~leaving[entry] &
              (instrument_q[entry] == in_msg_i.instrument);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Message and context storage
  // --------------------------------------------------------------------------

  crl_book_msg_t stored_msg;
  crl_ctx_t      stored_ctx;

  crl_ram_1r1w #(
      .Depth(RamDepth),
      .Width($bits(crl_book_msg_t))
  ) u_msg_ram (
      .clk_i  (clk_i),
      .re_i   (load),
      .raddr_i(RamAddrBits'(pick_index)),
      .rdata_o(stored_msg),
      .we_i   (in_valid_i),
      .waddr_i(RamAddrBits'(insert_index)),
      .wdata_i(in_msg_i)
  );

  crl_ram_1r1w #(
      .Depth(RamDepth),
      .Width($bits(crl_ctx_t))
  ) u_ctx_ram (
      .clk_i  (clk_i),
      .re_i   (load & pick_resume),
      .raddr_i(RamAddrBits'(pick_index)),
      .rdata_o(stored_ctx),
      .we_i   (finish_valid_i & finish_i.park),
      .waddr_i(RamAddrBits'(finish_index)),
      .wdata_i(finish_i.ctx)
  );

  // --------------------------------------------------------------------------
  // Issue output
  // --------------------------------------------------------------------------

  logic   resume_out_q;
  index_t issue_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q       <= 1'b0;
      resume_out_q  <= 1'b0;
      issue_index_q <= '0;
    end else if (output_free) begin
      offer_q <= load;
      if (load) begin
        resume_out_q  <= pick_resume;
        issue_index_q <= pick_index;
      end
    end
  end

  // The offer is dropped in the cycle after a take, before the take has
  // cleared offer_q, so the core can never take one message twice.
  assign issue_valid_o  = offer_q & ~accept_q;
  assign issue_o.msg    = stored_msg;
  assign issue_o.ctx    = resume_out_q ? stored_ctx : '0;
  assign issue_o.resume = resume_out_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_insert_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> state_q[insert_index] == EntryEmpty ||
                     (finish_valid_i && !finish_i.park && finish_index == insert_index));

  a_head_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(rob_head_i) < Entries);

  a_insert_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> 32'(in_msg_i.rob_index) < Entries);

  a_finish_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      finish_valid_i |-> state_q[finish_index] == EntryIssued);

  a_issue_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_o && !issue_ready_i |=> issue_valid_o && $stable(
      issue_o
  ));

  a_issue_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_o |-> index_t'(issue_o.msg.rob_index) == issue_index_q);

  a_barrier_at_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_o && issue_o.msg.barrier |-> issue_index_q == head_index);

  a_resume_at_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_o && issue_o.resume |-> issue_index_q == head_index);

  a_take_seen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_q |-> !load && !issue_valid_o);

  a_one_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pick));

  // Never two messages issued or parked on one instrument, and a barrier
  // never shares the pipeline with another message
  for (genvar first = 0; first < Entries; first++) begin : gen_exclusive
    for (genvar second = first + 1; second < Entries; second++) begin : gen_pair
      a_one_per_instrument :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(active[first] && active[second] &&
            (instrument_q[first] == instrument_q[second] || barrier_q[first] ||
             barrier_q[second])));
    end
  end
`endif

endmodule
