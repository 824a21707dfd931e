// ============================================================================
// crl_formal_scoreboard.sv
// Proof wrapper for the dispatcher scoreboard
// ============================================================================

module crl_formal_scoreboard #(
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

    input logic insert_request_i,
    input logic front_done_i,
    input logic instrument_i,
    input logic barrier_i,
    input logic issue_ready_i,
    input logic finish_request_i,
    input logic [crl_pkg::rob_w(Cfg)-1:0] finish_select_i,
    input logic park_request_i,
    input logic retire_request_i
);

  import crl_pkg::*;

  localparam int unsigned Entries = Cfg.MaxInFlight;
  localparam int unsigned IndexBits = rob_w(Cfg);

  typedef logic [IndexBits-1:0] index_t;
  typedef logic [Entries-1:0] entry_mask_t;

  // --------------------------------------------------------------------------
  // Reorder buffer and book pipeline stand-in
  // --------------------------------------------------------------------------

  index_t                      tail_q;
  index_t                      head_q;
  logic          [IndexBits:0] count_q;
  entry_mask_t                 done_q;
  entry_mask_t                 flight_q;
  entry_mask_t                 parked_q;
  entry_mask_t                 instrument_q;
  entry_mask_t                 barrier_q;

  logic                        insert;
  logic                        in_valid;
  crl_book_msg_t               in_msg;
  logic                        issue_valid;
  crl_issue_t                  issue;
  logic                        issued;
  index_t                      issue_index;
  logic                        finish_valid;
  crl_finish_t                 finish;
  logic                        retire;
  logic                        book_idle;

  assign insert = insert_request_i && (count_q != (IndexBits + 1)'(Entries));
  assign in_valid = insert && !front_done_i;
  assign issued = issue_valid && issue_ready_i;
  assign issue_index = index_t'(issue.msg.rob_index);
  assign finish_valid = finish_request_i && flight_q[finish_select_i] && !parked_q[finish_select_i];
  assign retire = retire_request_i && (count_q != '0) && done_q[head_q];
  assign book_idle = !(|(flight_q & ~parked_q));

  always_comb begin
    in_msg            = '0;
    in_msg.rob_index  = RobW'(tail_q);
    in_msg.instrument = InstW'(instrument_i);
    in_msg.barrier    = barrier_i;

    finish            = '0;
    finish.rob_index  = RobW'(finish_select_i);
    finish.park       = park_request_i && (finish_select_i != head_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q       <= '0;
      head_q       <= '0;
      count_q      <= '0;
      done_q       <= '0;
      flight_q     <= '0;
      parked_q     <= '0;
      instrument_q <= '0;
      barrier_q    <= '0;
    end else begin
      if (insert) begin
        tail_q               <= (tail_q == index_t'(Entries - 1)) ? '0 : tail_q + 1'b1;
        done_q[tail_q]       <= front_done_i;
        instrument_q[tail_q] <= instrument_i;
        barrier_q[tail_q]    <= barrier_i && !front_done_i;
      end

      if (issued) begin
        flight_q[issue_index] <= 1'b1;
        parked_q[issue_index] <= 1'b0;
      end

      if (finish_valid) begin
        if (finish.park) begin
          parked_q[finish_select_i] <= 1'b1;
        end else begin
          flight_q[finish_select_i] <= 1'b0;
          done_q[finish_select_i]   <= 1'b1;
        end
      end

      if (retire) begin
        head_q         <= (head_q == index_t'(Entries - 1)) ? '0 : head_q + 1'b1;
        done_q[head_q] <= 1'b0;
      end

      count_q <= count_q + (IndexBits + 1)'(insert) - (IndexBits + 1)'(retire);
    end
  end

  crl_dispatch #(
      .Cfg(Cfg)
  ) u_dispatch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_valid_i    (in_valid),
      .in_ready_o    (),
      .in_msg_i      (in_msg),
      .rob_head_i    (RobW'(head_q)),
      .book_idle_i   (book_idle),
      .issue_valid_o (issue_valid),
      .issue_ready_i (issue_ready_i),
      .issue_o       (issue),
      .finish_valid_i(finish_valid),
      .finish_i      (finish)
  );

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // Entries in flight (issued or parked) that share an instrument, or that
  // sit beside a barrier
  logic shared_instrument;

  always_comb begin
    shared_instrument = 1'b0;
    for (int first = 0; first < Entries; first++) begin
      for (int second = first + 1; second < Entries; second++) begin
        if (flight_q[first] && flight_q[second] &&
            (instrument_q[first] == instrument_q[second] || barrier_q[first] ||
             barrier_q[second])) begin
          shared_instrument = 1'b1;
        end
      end
    end
  end

  // A new issue while an older message on its instrument is not done
  logic older_open;

  always_comb begin
    older_open = 1'b0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (index_t'(index_t'(entry) - head_q) < index_t'(issue_index - head_q) &&
          !done_q[entry] && instrument_q[entry] == instrument_q[issue_index]) begin
        older_open = 1'b1;
      end
    end
  end

`ifdef FORMAL
  `include "crl_formal_reset.svh"

  always_comb begin
    if (rst_ni) begin
      a_one_per_instrument : assert (!shared_instrument);
    end
    if (rst_ni && issued && !issue.resume) begin
      a_issue_in_order : assert (!older_open);
    end
  end

  always_comb begin
    c_two_in_flight : cover (rst_ni && $countones(flight_q) == 2);
    c_resume : cover (rst_ni && issued && issue.resume);
    c_barrier : cover (rst_ni && issued && issue.msg.barrier);
  end
`else
  a_one_per_instrument :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !shared_instrument);

  a_issue_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issued && !issue.resume |-> !older_open);
`endif

endmodule
