// ============================================================================
// crl_ingress_pkg.sv
// Ingress operation and session row types
// ============================================================================

package crl_ingress_pkg;

  import crl_pkg::*;

  typedef enum logic [2:0] {
    OpNone,
    OpFrame,
    OpCod,
    OpDefine,
    OpReplaySeq,
    OpReplayDown
  } op_kind_e;

  // One operation of the session stage
  typedef struct packed {
    op_kind_e            kind;
    logic [PortW-1:0]    port;
    crl_frame_t          frame;
    logic [7:0]          reason;
    logic [SessionW-1:0] session;
    crl_body_session_t   define;
  } op_t;

  // Frames assembled per port and waiting for the session stage
  localparam int unsigned PendingDepth = 2;
  localparam int unsigned PendingBits = $clog2(PendingDepth + 1);
  typedef logic [PendingBits-1:0] pending_count_t;

  localparam int unsigned PeriodW = 54;
  localparam int unsigned TokenW = 16;

  // Session table row; period counts 1,024 ns units of time_i
  typedef struct packed {
    logic               enable;
    logic               cod;
    logic [PortW-1:0]   port;
    logic [31:0]        expected;
    logic [TokenW-1:0]  tokens;
    logic [PeriodW-1:0] period;
    logic [15:0]        rate;
    logic [TokenW-1:0]  burst;
  } session_row_t;

endpackage
