// ============================================================================
// crl_ffs.sv
// Pipelined two-level find-first-set
// ============================================================================

module crl_ffs #(
    parameter  int unsigned Width     = 512,
    parameter  bit          Highest   = 1'b0,
    localparam int unsigned IndexBits = $clog2(Width)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 in_valid_i,
    input  logic [    Width-1:0] in_bits_i,
    output logic                 out_valid_o,
    output logic                 out_found_o,
    output logic [IndexBits-1:0] out_index_o
);

  localparam int unsigned GroupWidth = 32;
  localparam int unsigned GroupBits = $clog2(GroupWidth);
  localparam int unsigned PairCount = GroupWidth / 2;
  localparam int unsigned NumGroups = Width / GroupWidth;
  localparam int unsigned Latency = (Width <= 512) ? 2 : 3;
  localparam int unsigned BlockFanin = (Latency == 2) ? NumGroups : 16;
  localparam int unsigned NumBlocks = NumGroups / BlockFanin;
  localparam int unsigned BlockBits = GroupBits + $clog2(BlockFanin);

  // ----------------------------------------------------------------------------
  // Search order
  // ----------------------------------------------------------------------------

  // The highest-bit search runs the lowest-bit tree on the reversed vector and
  // inverts the index at the output register, which costs no logic depth.
  logic [Width-1:0] search_bits;

  for (genvar bit_index = 0; bit_index < Width; bit_index++) begin : gen_order
    if (Highest) begin : gen_reverse
      assign search_bits[bit_index] = in_bits_i[Width-1-bit_index];
    end else begin : gen_forward
      assign search_bits[bit_index] = in_bits_i[bit_index];
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 1: pick within each group
  // ----------------------------------------------------------------------------

  logic [NumGroups-1:0]                group_found_d;
  logic [NumGroups-1:0][GroupBits-1:0] group_index_d;
  logic [NumGroups-1:0]                group_found_q;
  logic [NumGroups-1:0][GroupBits-1:0] group_index_q;
  logic                                group_valid_q;

  for (genvar group = 0; group < NumGroups; group++) begin : gen_group
    logic [PairCount-1:0]      pair_found;
    logic [PairCount-1:0][0:0] pair_upper;

    for (genvar pair = 0; pair < PairCount; pair++) begin : gen_pair
      localparam int unsigned Base = group * GroupWidth + pair * 2;

      assign pair_found[pair] = search_bits[Base] | search_bits[Base+1];
      assign pair_upper[pair] = ~search_bits[Base];
    end

    crl_ffs_pick #(
        .Count (PairCount),
        .InBits(1)
    ) u_group_pick (
        .valid_i  (pair_found),
        .payload_i(pair_upper),
        .found_o  (group_found_d[group]),
        .index_o  (group_index_d[group])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= 1'b0;
    end else begin
      group_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    group_found_q <= group_found_d;
    group_index_q <= group_index_d;
  end

  // ----------------------------------------------------------------------------
  // Stage 2: pick the first group of each block
  // ----------------------------------------------------------------------------

  logic [NumBlocks-1:0]                block_found_d;
  logic [NumBlocks-1:0][BlockBits-1:0] block_index_d;

  for (genvar block = 0; block < NumBlocks; block++) begin : gen_block
    crl_ffs_pick #(
        .Count (BlockFanin),
        .InBits(GroupBits)
    ) u_block_pick (
        .valid_i  (group_found_q[block*BlockFanin+:BlockFanin]),
        .payload_i(group_index_q[block*BlockFanin+:BlockFanin]),
        .found_o  (block_found_d[block]),
        .index_o  (block_index_d[block])
    );
  end

  // ----------------------------------------------------------------------------
  // Stage 3: pick the first block (above 512 bits)
  // ----------------------------------------------------------------------------

  logic                 final_valid;
  logic                 final_found;
  logic [IndexBits-1:0] final_index;

  if (Latency == 2) begin : gen_two_stage
    assign final_valid = group_valid_q;
    assign final_found = block_found_d[0];
    assign final_index = block_index_d[0];
  end else begin : gen_three_stage
    logic [NumBlocks-1:0]                block_found_q;
    logic [NumBlocks-1:0][BlockBits-1:0] block_index_q;
    logic                                block_valid_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        block_valid_q <= 1'b0;
      end else begin
        block_valid_q <= group_valid_q;
      end
    end

    always_ff @(posedge clk_i) begin
      block_found_q <= block_found_d;
      block_index_q <= block_index_d;
    end

    crl_ffs_pick #(
        .Count (NumBlocks),
        .InBits(BlockBits)
    ) u_final_pick (
        .valid_i  (block_found_q),
        .payload_i(block_index_q),
        .found_o  (final_found),
        .index_o  (final_index)
    );

    assign final_valid = block_valid_q;
  end

  // ----------------------------------------------------------------------------
  // Output register
  // ----------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= final_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    out_found_o <= final_found;
    out_index_o <= Highest ? ~final_index : final_index;
  end

  // ----------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (Width >= 64 && Width <= 2048 && (Width & (Width - 1)) == 0)
    else $fatal(1, "crl_ffs: Width must be a power of two from 64 to 2048");
    assert (Latency == crl_pkg::ffs_latency(Width))
    else $fatal(1, "crl_ffs: latency %0d differs from crl_pkg::ffs_latency", Latency);
  end

  logic [Width-1:0] check_bits[Latency];

  always_ff @(posedge clk_i) begin
    check_bits[0] <= in_bits_i;
    for (int unsigned stage = 1; stage < Latency; stage++) begin
      check_bits[stage] <= check_bits[stage-1];
    end
  end

  function automatic logic [Width-1:0] passed_bits(input logic [IndexBits-1:0] index);
    logic [Width-1:0] below;
    below = (Width'(1'b1) << index) - Width'(1'b1);
    return Highest ? ~below & ~(Width'(1'b1) << index) : below;
  endfunction

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> ##Latency out_valid_o);

  a_found :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> out_found_o == (|check_bits[Latency-1]));

  a_index_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && out_found_o |-> check_bits[Latency-1][out_index_o]);

  a_index_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && out_found_o |-> (check_bits[Latency-1] & passed_bits(
      out_index_o
  )) == '0);
`endif

endmodule
