// ============================================================================
// crl_control_cod.sv
// Per-port session lists and cancel-on-disconnect walk
// ============================================================================

module crl_control_cod #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    // Session definitions from the retire stream
    input logic                 retire_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only session definitions are read
    input crl_pkg::crl_retire_t retire_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Walk triggers
    input logic [Cfg.NumPorts-1:0] port_failed_i,
    input logic [Cfg.NumPorts-1:0] port_idle_i,

    // Direct request from the register file
    input  logic                         request_valid_i,
    output logic                         request_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // session numbers past NumSessions are cut to the table width
    input  logic [crl_pkg::SessionW-1:0] request_session_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                         cod_valid_o,
    input  logic                         cod_ready_i,
    output logic [crl_pkg::SessionW-1:0] cod_session_o,
    output logic [   crl_pkg::PortW-1:0] cod_port_o
);

  import crl_pkg::*;

  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned NumSessions = Cfg.NumSessions;
  localparam int unsigned PortSelW = clog2_min1(NumPorts);
  localparam int unsigned SessionAddrW = $clog2(NumSessions);
  localparam int unsigned DefineDepth = 4;

  typedef logic [SessionAddrW-1:0] session_t;
  typedef logic [PortSelW-1:0] port_t;

  typedef struct packed {
    logic  linked;
    port_t port;
  } info_t;

  typedef struct packed {
    session_t session;
    logic     bound;
    port_t    port;
  } define_t;

  typedef enum logic [2:0] {
    StIdle,
    StDefineRead,
    StDefineAppend,
    StWalkRead,
    StWalkEmit,
    StRequestRead
  } state_e;

  // --------------------------------------------------------------------------
  // Definition queue
  // --------------------------------------------------------------------------

  // Session definitions are config barriers, so they arrive far apart. The
  // queue only covers the cycles in which a walk step holds the tables.
  /* verilator lint_off UNUSEDSIGNAL */  // a definition carries more fields than the lists keep
  crl_body_session_t                             body;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                          define_push;
  logic                                          define_push_ready;
  define_t                                       define_in;
  logic                                          define_valid;
  logic                                          define_pop;
  define_t                                       define;
  logic              [$clog2(DefineDepth+1)-1:0] unused_define_count;

  assign body = crl_body_session_t'(retire_i.frame.body);
  assign define_push = retire_valid_i & retire_i.first & (retire_i.result.kind == ResAdminAck) &
                       (retire_i.frame.header.msg_type == MsgSessionDefine) &
                       (32'(body.session) < NumSessions);

  assign define_in.session = session_t'(body.session);
  assign define_in.bound = body.enable & (32'(body.port) < NumPorts);
  assign define_in.port = port_t'(body.port);

  crl_fifo #(
      .T    (define_t),
      .Depth(DefineDepth)
  ) u_define_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (define_push),
      .in_ready_o (define_push_ready),
      .in_data_i  (define_in),
      .out_valid_o(define_valid),
      .out_ready_i(define_pop),
      .out_data_o (define),
      .count_o    (unused_define_count)
  );

  // --------------------------------------------------------------------------
  // List storage
  // --------------------------------------------------------------------------

  logic     info_read;
  session_t info_raddr;
  info_t    info_rdata;
  logic     info_we;
  session_t info_waddr;
  info_t    info_wdata;
  session_t next_rdata;
  logic     next_we;
  session_t next_waddr;
  session_t next_wdata;
  session_t prev_rdata;
  logic     prev_we;
  session_t prev_waddr;
  session_t prev_wdata;

  crl_ram_1r1w #(
      .Depth(NumSessions),
      .Width($bits(info_t))
  ) u_info (
      .clk_i  (clk_i),
      .re_i   (info_read),
      .raddr_i(info_raddr),
      .rdata_o(info_rdata),
      .we_i   (info_we),
      .waddr_i(info_waddr),
      .wdata_i(info_wdata)
  );

  crl_ram_1r1w #(
      .Depth(NumSessions),
      .Width(SessionAddrW)
  ) u_next (
      .clk_i  (clk_i),
      .re_i   (info_read),
      .raddr_i(info_raddr),
      .rdata_o(next_rdata),
      .we_i   (next_we),
      .waddr_i(next_waddr),
      .wdata_i(next_wdata)
  );

  crl_ram_1r1w #(
      .Depth(NumSessions),
      .Width(SessionAddrW)
  ) u_prev (
      .clk_i  (clk_i),
      .re_i   (info_read),
      .raddr_i(info_raddr),
      .rdata_o(prev_rdata),
      .we_i   (prev_we),
      .waddr_i(prev_waddr),
      .wdata_i(prev_wdata)
  );

  session_t [NumPorts-1:0] head_q;
  session_t [NumPorts-1:0] tail_q;
  logic     [NumPorts-1:0] filled_q;

  // --------------------------------------------------------------------------
  // Walk triggers
  // --------------------------------------------------------------------------

  logic     [NumPorts-1:0] failed_q;
  logic     [NumPorts-1:0] pending_q;
  logic     [NumPorts-1:0] pending_clear;
  logic                    pending_any;
  port_t                   pending_port;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_q  <= '0;
      pending_q <= '0;
    end else begin
      failed_q  <= port_failed_i;
      pending_q <= (pending_q & ~pending_clear) | (port_failed_i & ~failed_q) | port_idle_i;
    end
  end

  always_comb begin
    pending_any  = 1'b0;
    pending_port = '0;
    for (int port = NumPorts - 1; port >= 0; port--) begin
      if (pending_q[port]) begin
        pending_any  = 1'b1;
        pending_port = port_t'(port);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Definition steps and walk
  // --------------------------------------------------------------------------

  state_e   state_q;
  logic     walking_init_q;
  session_t init_q;
  logic     walk_active_q;
  port_t    walk_port_q;
  session_t walk_session_q;
  session_t emit_session_q;
  port_t    emit_port_q;
  logic     output_free;
  logic     emit_load;
  logic     define_hits_emit;
  logic     define_hits_output;

  // Old position of the session being defined
  info_t    old_info;
  port_t    old_port;
  logic     unlink;
  logic     append;
  logic     is_head;
  logic     is_tail;
  logic     walk_is_last;
  logic     walk_emits;

  assign old_info     = info_rdata;
  assign old_port     = old_info.port;
  assign unlink       = old_info.linked & !(define.bound && old_port == define.port);
  assign append       = define.bound & !(old_info.linked && old_port == define.port);
  assign is_head      = (head_q[old_port] == define.session);
  assign is_tail      = (tail_q[old_port] == define.session);
  assign walk_is_last = (walk_session_q == tail_q[walk_port_q]);
  assign walk_emits   = info_rdata.linked & (info_rdata.port == walk_port_q);

  always_comb begin
    info_read     = 1'b0;
    info_raddr    = define.session;
    info_we       = 1'b0;
    info_waddr    = define.session;
    info_wdata    = '{linked: define.bound, port: define.port};
    next_we       = 1'b0;
    next_waddr    = prev_rdata;
    next_wdata    = next_rdata;
    prev_we       = 1'b0;
    prev_waddr    = next_rdata;
    prev_wdata    = prev_rdata;
    define_pop    = 1'b0;
    pending_clear = '0;
    emit_load     = 1'b0;

    if (walking_init_q) begin
      info_we    = 1'b1;
      info_waddr = init_q;
      info_wdata = '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (define_valid) begin
            info_read = 1'b1;
          end else if (request_valid_i) begin
            info_read  = 1'b1;
            info_raddr = session_t'(request_session_i);
          end else if (walk_active_q) begin
            info_read  = 1'b1;
            info_raddr = walk_session_q;
          end else if (pending_any) begin
            pending_clear[pending_port] = 1'b1;
          end
        end

        // Unlink from the old port's list
        StDefineRead: begin
          next_we = unlink & !is_head;
          prev_we = unlink & !is_tail;
        end

        // Append at the tail of the new port's list. The decision still uses
        // the RAM data of the read step, which holds because no read is issued
        // in between.
        StDefineAppend: begin
          info_we    = 1'b1;
          define_pop = 1'b1;
          next_we    = append & filled_q[define.port];
          next_waddr = tail_q[define.port];
          next_wdata = define.session;
          prev_we    = append & filled_q[define.port];
          prev_waddr = define.session;
          prev_wdata = tail_q[define.port];
        end

        StWalkEmit: begin
          emit_load = output_free & !define_hits_emit;
        end

        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StIdle;
      walking_init_q <= 1'b1;
      init_q         <= '0;
      walk_active_q  <= 1'b0;
      walk_port_q    <= '0;
      walk_session_q <= '0;
      emit_session_q <= '0;
      emit_port_q    <= '0;
      head_q         <= '0;
      tail_q         <= '0;
      filled_q       <= '0;
    end else if (walking_init_q) begin
      init_q <= init_q + 1'b1;
      if (32'(init_q) == NumSessions - 1) begin
        walking_init_q <= 1'b0;
      end
    end else begin
      unique case (state_q)
        StIdle: begin
          if (define_valid) begin
            state_q <= StDefineRead;
          end else if (request_valid_i) begin
            emit_session_q <= session_t'(request_session_i);
            state_q        <= StRequestRead;
          end else if (walk_active_q) begin
            state_q <= StWalkRead;
          end else if (pending_any) begin
            walk_active_q  <= filled_q[pending_port];
            walk_port_q    <= pending_port;
            walk_session_q <= head_q[pending_port];
          end
        end

        StDefineRead: begin
          if (unlink) begin
            if (is_head) begin
              head_q[old_port] <= next_rdata;
            end
            if (is_tail) begin
              tail_q[old_port] <= prev_rdata;
            end
            if (is_head && is_tail) begin
              filled_q[old_port] <= 1'b0;
            end
            // A walk waiting to visit this session moves on to its successor
            if (walk_active_q && walk_session_q == define.session) begin
              walk_session_q <= next_rdata;
              walk_active_q  <= !is_tail;
            end
          end
          state_q <= StDefineAppend;
        end

        StDefineAppend: begin
          if (append) begin
            tail_q[define.port]   <= define.session;
            filled_q[define.port] <= 1'b1;
            if (!filled_q[define.port]) begin
              head_q[define.port] <= define.session;
            end
          end
          state_q <= StIdle;
        end

        StWalkRead: begin
          walk_session_q <= next_rdata;
          emit_session_q <= walk_session_q;
          emit_port_q    <= walk_port_q;
          if (walk_is_last) begin
            walk_active_q <= 1'b0;
          end
          state_q <= walk_emits ? StWalkEmit : StIdle;
        end

        StWalkEmit: begin
          if (emit_load || define_hits_emit) begin
            state_q <= StIdle;
          end
        end

        // A session that no list holds is disabled by its definition and
        // has nothing to disconnect
        StRequestRead: begin
          emit_port_q <= info_rdata.port;
          state_q     <= (info_rdata.linked && !define_hits_emit) ? StWalkEmit : StIdle;
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  assign init_done_o = !walking_init_q;

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------

  logic     cod_valid_q;
  session_t cod_session_q;

  port_t    cod_port_q;

  // A request is read from the info table for its port, so it is taken only
  // when no definition is waiting, as the walk is.
  assign request_ready_o    = !walking_init_q & (state_q == StIdle) & !define_valid;
  assign output_free        = !cod_valid_q | cod_ready_i;

  // A retired definition of an offered session drops the offer, which would
  // otherwise disconnect the new logon
  assign define_hits_emit   = define_push & (define_in.session == emit_session_q);
  assign define_hits_output = define_push & (define_in.session == cod_session_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cod_valid_q   <= 1'b0;
      cod_session_q <= '0;
      cod_port_q    <= '0;
    end else if (output_free) begin
      cod_valid_q <= emit_load;
      if (emit_load) begin
        cod_session_q <= emit_session_q;
        cod_port_q    <= emit_port_q;
      end
    end else if (define_hits_output) begin
      cod_valid_q <= 1'b0;
    end
  end

  assign cod_valid_o   = cod_valid_q;
  assign cod_session_o = SessionW'(cod_session_q);
  assign cod_port_o    = PortW'(cod_port_q);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_define_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) define_push |-> define_push_ready);

  a_cod_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cod_valid_o && !cod_ready_i && !define_hits_output |=> cod_valid_o && $stable(
      cod_session_o
  ) && $stable(
      cod_port_o
  ));

  a_walk_in_list :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_active_q |-> filled_q[walk_port_q]);

  a_define_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walking_init_q |-> !define_push);
`endif

endmodule
