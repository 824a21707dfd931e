// ============================================================================
// crl_match_walk.sv
// Session list walker of a session mass cancel
// ============================================================================

module crl_match_walk #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                         start_i,
    input logic [crl_pkg::SessionW-1:0] session_i,
    input logic                         one_instrument_i,
    input logic [   crl_pkg::InstW-1:0] instrument_i,

    // Session list reads in the order pool
    output logic                         head_read_o,
    output logic [crl_pkg::SessionW-1:0] head_index_o,
    input  logic                         head_valid_i,
    input  logic [   crl_pkg::SlotW-1:0] head_i,
    input  logic [   crl_pkg::InstW-1:0] head_instrument_i,
    output logic                         next_read_o,
    output logic [   crl_pkg::SlotW-1:0] next_index_o,
    input  logic                         next_valid_i,
    input  logic [   crl_pkg::SlotW-1:0] next_i,
    input  logic [   crl_pkg::InstW-1:0] next_instrument_i,

    // Slots for walk-cancel ops
    output logic                      slot_valid_o,
    output logic [crl_pkg::SlotW-1:0] slot_o,
    input  logic                      pop_i,
    output logic                      done_o
);

  import crl_pkg::*;

  localparam int unsigned Depth = 4;
  localparam int unsigned CountBits = $clog2(Depth + 1);
  localparam int unsigned SettleBits = 4;

  // The pool's last list write for a retired beat comes at most 12 cycles
  // after it takes the beat, and a session mass cancel is a barrier, so the
  // head is read 14 or 15 cycles after the start.
  localparam logic [SettleBits-1:0] SettleCycles = SettleBits'(12);

  typedef enum logic [2:0] {
    WalkIdle,
    WalkSettle,
    WalkHead,
    WalkNext,
    WalkEnd
  } walk_state_e;

  walk_state_e                             state_q;
  logic        [SettleBits-1:0]            settle_q;
  logic                                    read_cycle_q;
  logic        [           1:0]            read_age_q;
  logic        [           1:0]            head_age_q;
  logic        [     SlotW-1:0]            last_slot_q;
  logic        [  SessionW-1:0]            session_q;
  logic                                    one_instrument_q;
  logic        [     InstW-1:0]            instrument_q;
  logic                                    in_flight;
  logic                                    arrive;
  logic                                    head_arrive;

  // --------------------------------------------------------------------------
  // Slot FIFO
  // --------------------------------------------------------------------------

  logic        [     Depth-1:0][SlotW-1:0] fifo_q;
  logic        [ CountBits-1:0]            count_q;
  logic                                    push;
  logic        [     SlotW-1:0]            push_slot;
  logic                                    found;
  logic        [     InstW-1:0]            found_instrument;
  logic                                    room;

  assign slot_valid_o = count_q != '0;
  assign slot_o       = fifo_q[0];
  // Room is judged without this cycle's push, which keeps the instrument
  // compare out of the read request path.
  assign room         = count_q < CountBits'(Depth - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_q  <= '0;
      count_q <= '0;
    end else begin
      if (pop_i) begin
        for (int index = 0; index < Depth - 1; index++) begin
          fifo_q[index] <= fifo_q[index+1];
        end
      end
      if (push) begin
        fifo_q[count_q-CountBits'(pop_i)] <= push_slot;
      end
      count_q <= count_q + CountBits'(push) - CountBits'(pop_i);
    end
  end

  // --------------------------------------------------------------------------
  // List reads
  // --------------------------------------------------------------------------

  // Reads take every other cycle and return two cycles later, so read data
  // always lands in a read cycle and becomes the next address at once. The
  // pool uses the cycles between for its own list passes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_cycle_q <= 1'b0;
    end else begin
      read_cycle_q <= !read_cycle_q;
    end
  end

  assign in_flight = read_age_q != '0;
  assign arrive = read_age_q[1];
  assign head_arrive = head_age_q[1];

  assign head_read_o = state_q == WalkHead && read_cycle_q && !in_flight;
  assign head_index_o = session_q;
  assign next_read_o  = read_cycle_q && room &&
                        ((arrive && found) || (state_q == WalkNext && !in_flight));
  assign next_index_o = arrive ? push_slot : last_slot_q;

  // Orders of other instruments are passed over without an op
  always_comb begin
    found            = 1'b0;
    push_slot        = head_i;
    found_instrument = head_instrument_i;
    if (arrive) begin
      if (head_arrive) begin
        found = head_valid_i;
      end else begin
        found            = next_valid_i;
        push_slot        = next_i;
        found_instrument = next_instrument_i;
      end
    end
    push = found && (!one_instrument_q || found_instrument == instrument_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= WalkIdle;
      settle_q         <= '0;
      read_age_q       <= '0;
      head_age_q       <= '0;
      last_slot_q      <= '0;
      session_q        <= '0;
      one_instrument_q <= 1'b0;
      instrument_q     <= '0;
    end else begin
      read_age_q <= {read_age_q[0], head_read_o || next_read_o};
      head_age_q <= {head_age_q[0], head_read_o};
      if (found) begin
        last_slot_q <= push_slot;
      end

      unique case (state_q)
        WalkIdle, WalkEnd: begin
          if (start_i) begin
            state_q          <= WalkSettle;
            settle_q         <= '0;
            session_q        <= session_i;
            one_instrument_q <= one_instrument_i;
            instrument_q     <= instrument_i;
          end
        end
        WalkSettle: begin
          settle_q <= settle_q + 1'b1;
          if (settle_q == SettleCycles) begin
            state_q <= WalkHead;
          end
        end
        WalkHead, WalkNext: begin
          if (arrive) begin
            state_q <= found ? WalkNext : WalkEnd;
          end
        end
        default: state_q <= WalkIdle;
      endcase
    end
  end

  assign done_o = state_q == WalkEnd && count_q == '0;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_slot_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> 32'(push_slot) < Cfg.NumOrders);

  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> slot_valid_o);

  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push |-> count_q < CountBits'(Depth) || pop_i);

  a_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(head_read_o && next_read_o));

  // The order pool counts the walker's phase from the head read and gives
  // its own passes the cycles between. Reads and returns are checked against
  // that count, not against read_cycle_q, which gates the reads.
  logic pool_phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_phase_q <= 1'b0;
    end else begin
      pool_phase_q <= head_read_o ? 1'b0 : !pool_phase_q;
    end
  end

  a_read_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      next_read_o |-> pool_phase_q && state_q inside {WalkHead, WalkNext});

  a_arrive_in_read_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arrive |-> pool_phase_q);
`endif

endmodule
