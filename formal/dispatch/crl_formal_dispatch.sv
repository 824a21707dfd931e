// ============================================================================
// crl_formal_dispatch.sv
// Proof wrapper for the dispatcher scoreboard
// ============================================================================

module crl_formal_dispatch #(
    parameter crl_pkg::crl_cfg_t Cfg = '{
        NumPorts: 2,
        NumSessions: 16,
        NumInstruments: 2,
        NumTicks: 64,
        NumOrders: 1024,
        MaxInFlight: 4,
        EnAuction: 1'b1,
        EnIceberg: 1'b1,
        EnStp: 1'b1,
        EnPriceBand: 1'b1
    }
) (
    input logic clk_i,
    input logic rst_ni,
    input logic release_request_i,
    input logic release_skip_i,
    input logic release_instrument_i,
    input logic release_barrier_i,
    input logic issue_ready_i,
    input logic idle_request_i,
    input logic finish_request_i,
    input logic [crl_pkg::rob_w(Cfg)-1:0] finish_index_i,
    input logic finish_park_i,
    input logic retire_request_i
);

  import crl_pkg::*;

  localparam int unsigned Entries = Cfg.MaxInFlight;
  localparam int unsigned IndexBits = rob_w(Cfg);

  typedef logic [IndexBits-1:0] index_t;

  typedef enum logic [2:0] {
    ShadowFree,
    ShadowWaiting,
    ShadowIssued,
    ShadowParked,
    ShadowDone
  } shadow_e;

  // --------------------------------------------------------------------------
  // Sequencer, reorder buffer and book pipeline stand-ins
  // --------------------------------------------------------------------------

  // Each reorder buffer index is released in turn, either into the window or
  // as a message that completes in the front, and retires in order once done
  shadow_e       [Entries-1:0] shadow_q;
  logic          [Entries-1:0] instrument_q;
  logic          [Entries-1:0] barrier_q;
  index_t                      head_q;
  index_t                      tail_q;
  logic          [IndexBits:0] count_q;

  logic                        insert;
  logic                        skip;
  logic                        retire;
  logic                        finish;
  logic                        handshake;
  logic                        book_idle;
  logic                        in_ready;
  logic                        issue_valid;
  crl_issue_t                  issue;
  crl_book_msg_t               insert_msg;
  crl_finish_t                 finish_msg;
  index_t                      issue_index;
  logic                        any_issued;

  function automatic index_t advance(index_t index);
    return (32'(index) == Entries - 1) ? '0 : index + 1'b1;
  endfunction

  always_comb begin
    any_issued = 1'b0;
    for (int entry = 0; entry < Entries; entry++) begin
      any_issued |= shadow_q[entry] == ShadowIssued;
    end
  end

  assign insert = release_request_i & !release_skip_i & (32'(count_q) < Entries);
  assign skip = release_request_i & release_skip_i & (32'(count_q) < Entries);
  assign retire = retire_request_i & (count_q != '0) & (shadow_q[head_q] == ShadowDone);
  assign finish = finish_request_i & (32'(finish_index_i) < Entries) &
      (shadow_q[finish_index_i] == ShadowIssued) & (!finish_park_i || finish_index_i != head_q);
  assign handshake = issue_valid & issue_ready_i;
  assign issue_index = index_t'(issue.msg.rob_index);
  assign book_idle = idle_request_i & !any_issued;

  always_comb begin
    insert_msg            = '0;
    insert_msg.rob_index  = RobW'(tail_q);
    insert_msg.instrument = InstW'(release_instrument_i);
    insert_msg.barrier    = release_barrier_i;
    finish_msg            = '0;
    finish_msg.rob_index  = RobW'(finish_index_i);
    finish_msg.park       = finish_park_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < Entries; entry++) begin
        shadow_q[entry] <= ShadowFree;
      end
      instrument_q <= '0;
      barrier_q    <= '0;
      head_q       <= '0;
      tail_q       <= '0;
      count_q      <= '0;
    end else begin
      if (handshake) begin
        shadow_q[issue_index] <= ShadowIssued;
      end
      if (finish) begin
        shadow_q[finish_index_i] <= finish_park_i ? ShadowParked : ShadowDone;
      end
      if (insert || skip) begin
        shadow_q[tail_q]     <= insert ? ShadowWaiting : ShadowDone;
        instrument_q[tail_q] <= release_instrument_i;
        barrier_q[tail_q]    <= insert & release_barrier_i;
        tail_q               <= advance(tail_q);
      end
      if (retire) begin
        shadow_q[head_q] <= ShadowFree;
        head_q           <= advance(head_q);
      end
      count_q <= count_q + (insert || skip) - retire;
    end
  end

  crl_dispatch #(
      .Cfg(Cfg)
  ) u_dispatch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_valid_i    (insert),
      .in_ready_o    (in_ready),
      .in_msg_i      (insert_msg),
      .rob_head_i    (RobW'((count_q == '0) ? tail_q : head_q)),
      .book_idle_i   (book_idle),
      .issue_valid_o (issue_valid),
      .issue_ready_i (issue_ready_i),
      .issue_o       (issue),
      .finish_valid_i(finish),
      .finish_i      (finish_msg)
  );

  // --------------------------------------------------------------------------
  // Refused offer
  // --------------------------------------------------------------------------

  logic   held_q;
  index_t held_index_q;
  logic   held_resume_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= 1'b0;
      held_index_q  <= '0;
      held_resume_q <= 1'b0;
    end else begin
      held_q        <= issue_valid & !issue_ready_i;
      held_index_q  <= issue_index;
      held_resume_q <= issue.resume;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // Entries younger than the head come later in index order from the head
  function automatic logic older(index_t first, index_t second);
    index_t first_age;
    index_t second_age;
    first_age  = index_t'(first - head_q);
    second_age = index_t'(second - head_q);
    return first_age < second_age;
  endfunction

  logic new_issue_clear;
  logic resume_legal;
  logic in_order;
  logic barrier_alone;
  logic barrier_running;

  always_comb begin
    new_issue_clear = shadow_q[issue_index] == ShadowWaiting;
    resume_legal    = (shadow_q[issue_index] == ShadowParked) && (issue_index == head_q) &&
        (count_q != '0);
    in_order = 1'b1;
    barrier_alone = 1'b1;
    barrier_running = 1'b0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (index_t'(entry) != issue_index) begin
        // Nothing else on the instrument is issued or parked
        if ((shadow_q[entry] == ShadowIssued || shadow_q[entry] == ShadowParked) &&
            (instrument_q[entry] == instrument_q[issue_index] || barrier_q[entry] ||
             barrier_q[issue_index])) begin
          new_issue_clear = 1'b0;
        end
        // Nothing older on the instrument, and no older barrier, still waits
        if (shadow_q[entry] == ShadowWaiting && older(
                index_t'(entry), issue_index
            ) && (instrument_q[entry] == instrument_q[issue_index] || barrier_q[entry])) begin
          in_order = 1'b0;
        end
      end
    end
    if (barrier_q[issue_index] && issue_index != head_q) begin
      barrier_alone = 1'b0;
    end
    // A barrier taken by the core and not yet finished. The core leaves a
    // session walk out of its take, so nothing may be offered meanwhile.
    for (int entry = 0; entry < Entries; entry++) begin
      if ((shadow_q[entry] == ShadowIssued || shadow_q[entry] == ShadowParked) &&
          barrier_q[entry]) begin
        barrier_running = 1'b1;
      end
    end
  end

`ifdef FORMAL
  `include "crl_formal_reset.svh"

  always_comb begin
    if (rst_ni) begin
      a_always_ready : assert (in_ready);
    end
    if (rst_ni && handshake && !issue.resume) begin
      a_one_per_instrument : assert (new_issue_clear);
      a_in_order : assert (in_order);
      a_barrier_at_head : assert (barrier_alone);
    end
    if (rst_ni && handshake && issue.resume) begin
      a_resume_at_head : assert (resume_legal);
    end
    if (rst_ni && held_q) begin
      a_offer_held : assert (issue_valid && issue_index == held_index_q &&
                             issue.resume == held_resume_q);
    end
    if (rst_ni && barrier_running) begin
      a_barrier_quiet : assert (!issue_valid);
    end
  end

  always_comb begin
    c_barrier : cover (rst_ni && handshake && issue.msg.barrier);
    c_resume : cover (rst_ni && handshake && issue.resume);
    c_held_then_taken : cover (rst_ni && handshake && held_q);
    c_barrier_finish : cover (rst_ni && barrier_running && finish);
  end
`else
  a_one_per_instrument :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handshake && !issue.resume |-> new_issue_clear);

  a_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) handshake && !issue.resume |-> in_order);

  a_barrier_at_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handshake && !issue.resume |-> barrier_alone);

  a_resume_at_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handshake && issue.resume |-> resume_legal);

  a_offer_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_q |-> issue_valid && issue_index == held_index_q && issue.resume == held_resume_q);

  a_barrier_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) barrier_running |-> !issue_valid);
`endif

endmodule
