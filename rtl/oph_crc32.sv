// Image CRC-32

module oph_crc32
  import oph_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_clear,
  input  logic                  i_valid,
  input  logic [AXI_DATA_W-1:0] i_data,
  output logic [          31:0] o_crc
);

  localparam int CRC_W = 32;
  localparam logic [CRC_W-1:0] CRC_POLY = 32'hEDB8_8320;
  localparam logic [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;

  // State slices, each updated under its own copy of the term valid
  localparam int SLICES = 4;
  localparam int SLICE_W = CRC_W / SLICES;

  // Advance a reflected CRC over one beat, bit 0 first
  function automatic logic [CRC_W-1:0] crc_beat(input logic [CRC_W-1:0] state,
                                                input logic [AXI_DATA_W-1:0] data);
    logic [CRC_W-1:0] crc;
    logic feedback;
    crc = state;
    for (int bit_index = 0; bit_index < AXI_DATA_W; bit_index++) begin
      feedback = crc[0] ^ data[bit_index];
      crc = (crc >> 1) ^ (CRC_POLY & {CRC_W{feedback}});
    end
    return crc;
  endfunction

  // Build the XOR masks of the data and state terms
  function automatic logic [CRC_W-1:0][AXI_DATA_W-1:0] data_masks();
    logic [CRC_W-1:0][AXI_DATA_W-1:0] masks;
    logic [CRC_W-1:0] column;
    masks = '0;
    for (int in_bit = 0; in_bit < AXI_DATA_W; in_bit++) begin
      column = crc_beat('0, AXI_DATA_W'(1) << in_bit);
      for (int out_bit = 0; out_bit < CRC_W; out_bit++) begin
        masks[out_bit][in_bit] = column[out_bit];
      end
    end
    return masks;
  endfunction

  function automatic logic [CRC_W-1:0][CRC_W-1:0] state_masks();
    logic [CRC_W-1:0][CRC_W-1:0] masks;
    logic [CRC_W-1:0] column;
    masks = '0;
    for (int in_bit = 0; in_bit < CRC_W; in_bit++) begin
      column = crc_beat(CRC_W'(1) << in_bit, '0);
      for (int out_bit = 0; out_bit < CRC_W; out_bit++) begin
        masks[out_bit][in_bit] = column[out_bit];
      end
    end
    return masks;
  endfunction

  localparam logic [CRC_W-1:0][AXI_DATA_W-1:0] DATA_MASKS = data_masks();
  localparam logic [CRC_W-1:0][CRC_W-1:0] STATE_MASKS = state_masks();

  logic [ CRC_W-1:0] term_nxt;
  logic [ CRC_W-1:0] term_r;
  logic [SLICES-1:0] term_valid_r;
  logic [CRC_W-1:0] term_mask;
  logic [ CRC_W-1:0] state_nxt;
  logic [ CRC_W-1:0] state_r;

  // The CRC is linear, so the data term is computed a stage ahead and only the
  // 32-bit state update stays in the feedback loop.
  always_comb begin
    for (int out_bit = 0; out_bit < CRC_W; out_bit++) begin
      term_nxt[out_bit] = ^(i_data & DATA_MASKS[out_bit]);
    end
  end

  for (genvar out_bit = 0; out_bit < CRC_W; out_bit++) begin : gen_term_mask
    assign term_mask[out_bit] = term_valid_r[out_bit/SLICE_W];
  end

  always_comb begin
    state_nxt = state_r;
    for (int out_bit = 0; out_bit < CRC_W; out_bit++) begin
      if (term_mask[out_bit]) begin
        state_nxt[out_bit] = (^(state_r & STATE_MASKS[out_bit])) ^ term_r[out_bit];
      end
    end
  end

  // Register the data term
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      term_valid_r <= '0;
    end else begin
      term_valid_r <= {SLICES{i_valid}};
    end
  end

  always_ff @(posedge i_clk) begin
    term_r <= term_nxt;
  end

  // Update the state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r <= CRC_INIT;
    end else begin
      state_r <= state_nxt;
    end
  end

  assign o_crc = ~state_r;

`ifndef SYNTHESIS
  state_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   !$isunknown(state_r));
  term_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   term_valid_r[0] |-> !$isunknown(term_r));

  // Every slice's copy follows the first
  term_copies_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      term_valid_r == {SLICES{term_valid_r[0]}})
  else $error("oph_crc32: term valid copies differ");
`endif
`ifdef FORMAL
  term_copies_p :
  assert property (@(posedge i_clk) !i_rst_n || term_valid_r == {SLICES{term_valid_r[0]}});
`endif

endmodule
