// ============================================================================
// crl_risk_count.sv
// Order slots held per instrument
// ============================================================================

module crl_risk_count #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // Initialization walk, as wide as the widest table of the unit
    input logic                         walk_i,
    input logic [crl_pkg::SessionW-1:0] walk_row_i,

    // Slot taken by the front
    input logic                      take_i,
    input logic [crl_pkg::InstW-1:0] take_instrument_i,

    // Retire stream
    input logic                 retire_valid_i,
    input crl_pkg::crl_retire_t retire_i,

    // Counts of one instrument, for a definition at the reorder buffer head
    input  logic                      probe_i,
    input  logic [crl_pkg::InstW-1:0] probe_instrument_i,
    output logic                      probe_ready_o,
    output logic                      probe_held_o
);

  import crl_pkg::*;

  localparam int unsigned Rows = (Cfg.NumInstruments < 2) ? 2 : Cfg.NumInstruments;
  localparam int unsigned AddrBits = $clog2(Rows);
  localparam int unsigned CountW = slot_w(Cfg) + 1;
  localparam int unsigned ReadLatency = 1;
  localparam int unsigned Tables = 2;
  localparam int unsigned TableTaken = 0;
  localparam int unsigned TableReturned = 1;

  // A probe read issued once the tables are quiet returns its rows
  // ReadLatency cycles later, and the compare takes one more.
  localparam int unsigned ProbeCycles = ReadLatency + 1;
  localparam int unsigned QuietBits = $clog2(ProbeCycles + 1);

  typedef logic [AddrBits-1:0] addr_t;
  typedef logic [CountW-1:0] count_t;

  typedef struct packed {
    logic       valid;
    addr_t      row;
    logic [1:0] delta;
  } update_t;

  // --------------------------------------------------------------------------
  // Update requests
  // --------------------------------------------------------------------------

  logic    [1:0] returned;
  logic          walk_write;
  update_t       request    [Tables];

  assign walk_write = walk_i & (32'(walk_row_i) < Rows);

  assign returned = 2'((retire_i.result.pool_op == PoolFree) |
                       (retire_i.result.pool_op == PoolUnlinkFree)) +
      2'(retire_i.result.free_contra);

  assign request[TableTaken] = '{valid: take_i, row: addr_t'(take_instrument_i), delta: 2'd1};
  assign request[TableReturned] = '{
          valid: retire_valid_i & (returned != '0),
          row: addr_t'(retire_i.result.instrument),
          delta: returned
      };

  // verilator lint_off UNUSEDSIGNAL
  logic unused_fields;  // only the slot returns of a beat are counted
  assign unused_fields = ^retire_i;
  // verilator lint_on UNUSEDSIGNAL

  // --------------------------------------------------------------------------
  // Read-modify-write pipelines
  // --------------------------------------------------------------------------

  // Each table takes at most one update per cycle: registered request, read,
  // then add and write. A write lands in the cycle of the next read, which
  // still returns the old row, so the last ReadLatency writes are forwarded.
  update_t [Tables-1:0]                  request_q;
  update_t [Tables-1:0][ReadLatency-1:0] read_q;
  update_t [Tables-1:0][ReadLatency-1:0] written_q;
  count_t  [Tables-1:0][ReadLatency-1:0] written_data_q;
  count_t  [Tables-1:0]                  read_data;
  count_t  [Tables-1:0]                  base;
  count_t  [Tables-1:0]                  updated;
  update_t [Tables-1:0]                  writing;

  for (genvar table_index = 0; table_index < Tables; table_index++) begin : gen_table
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        request_q[table_index] <= '0;
        read_q[table_index]    <= '0;
        written_q[table_index] <= '0;
      end else begin
        request_q[table_index]    <= request[table_index];
        read_q[table_index][0]    <= request_q[table_index];
        written_q[table_index][0] <= writing[table_index];
        for (int age = 1; age < ReadLatency; age++) begin
          read_q[table_index][age]    <= read_q[table_index][age-1];
          written_q[table_index][age] <= written_q[table_index][age-1];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      written_data_q[table_index][0] <= updated[table_index];
      for (int age = 1; age < ReadLatency; age++) begin
        written_data_q[table_index][age] <= written_data_q[table_index][age-1];
      end
    end

    // Youngest write of the row wins
    always_comb begin
      base[table_index] = read_data[table_index];
      for (int age = ReadLatency - 1; age >= 0; age--) begin
        if (written_q[table_index][age].valid &&
            written_q[table_index][age].row == writing[table_index].row) begin
          base[table_index] = written_data_q[table_index][age];
        end
      end
    end

    assign writing[table_index] = read_q[table_index][ReadLatency-1];
    assign updated[table_index] = base[table_index] + count_t'(writing[table_index].delta);

    crl_ram_1r1w #(
        .Depth      (Rows),
        .Width      (CountW),
        .ReadLatency(ReadLatency)
    ) u_ram (
        .clk_i(clk_i),
        .re_i(request_q[table_index].valid | probe_i),
        .raddr_i(request_q[table_index].valid ? request_q[table_index].row :
                                                addr_t'(probe_instrument_i)),
        .rdata_o(read_data[table_index]),
        .we_i(walk_write | writing[table_index].valid),
        .waddr_i(walk_i ? addr_t'(walk_row_i) : writing[table_index].row),
        .wdata_i(walk_i ? '0 : updated[table_index])
    );
  end

  // --------------------------------------------------------------------------
  // Probe
  // --------------------------------------------------------------------------

  // An update reaches the busy term one cycle after its request, so the
  // front's slot pop stays off the settle path. A probe starts only once
  // every older retire beat has been presented, so nothing arrives later.
  logic                 busy;
  logic [QuietBits-1:0] quiet_q;
  logic                 held_q;

  always_comb begin
    busy = 1'b0;
    for (int table_index = 0; table_index < Tables; table_index++) begin
      busy |= request_q[table_index].valid;
      for (int age = 0; age < ReadLatency; age++) begin
        busy |= read_q[table_index][age].valid;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
      held_q  <= 1'b0;
    end else begin
      held_q <= read_data[TableTaken] != read_data[TableReturned];
      if (!probe_i || busy) begin
        quiet_q <= '0;
      end else if (quiet_q != QuietBits'(ProbeCycles)) begin
        quiet_q <= quiet_q + 1'b1;
      end
    end
  end

  // Ready is taken from the register alone, which keeps the head compare off
  // the front's advance path. It stays set for one cycle after the probe
  // ends, when the front holds no definition that passed its checks, because
  // the config barrier admits nothing behind a definition until it retires.
  assign probe_ready_o = quiet_q == QuietBits'(ProbeCycles);
  assign probe_held_o  = held_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Orders held per instrument, counted as the requests arrive
  int held_model[Rows];
  int walk_rows_q;
  int taken_row;
  int returned_row;
  int returned_delta;

  assign taken_row      = int'(request[TableTaken].row);
  assign returned_row   = int'(request[TableReturned].row);
  assign returned_delta = request[TableReturned].valid ? int'(request[TableReturned].delta) : 0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int row = 0; row < Rows; row++) held_model[row] <= 0;
      walk_rows_q <= 0;
    end else begin
      if (request[TableTaken].valid && taken_row == returned_row) begin
        held_model[taken_row] <= held_model[taken_row] + 1 - returned_delta;
      end else begin
        if (request[TableTaken].valid) held_model[taken_row] <= held_model[taken_row] + 1;
        if (request[TableReturned].valid) begin
          held_model[returned_row] <= held_model[returned_row] - returned_delta;
        end
      end
      if (walk_write) begin
        walk_rows_q <= walk_rows_q + 1;
      end
    end
  end

  a_take_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_i |-> 32'(take_instrument_i) < Cfg.NumInstruments);

  a_return_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      request[TableReturned].valid |-> 32'(retire_i.result.instrument) < Cfg.NumInstruments);

  a_probe_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      probe_i |-> 32'(probe_instrument_i) < Cfg.NumInstruments);

  a_no_update_in_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_i |-> !busy);

  a_walk_covers_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(walk_i) |-> walk_rows_q >= Rows);

  // The row updated last cycle holds its new count in the model
  for (genvar table_index = 0; table_index < Tables; table_index++) begin : gen_count_checks
    a_held_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        request_q[table_index].valid |->
        held_model[request_q[table_index].row] >= 0 &&
        held_model[request_q[table_index].row] <= int'(Cfg.NumOrders));
  end

  a_probe_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      probe_i && probe_ready_o |->
      !busy && !request[TableTaken].valid && !request[TableReturned].valid);

  a_probe_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      probe_i && probe_ready_o |->
      probe_held_o == (held_model[addr_t'(probe_instrument_i)] != 0));
`endif

endmodule
