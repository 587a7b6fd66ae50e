// Decision registers of both banks

module oph_csr_decision
  import oph_pkg::*;
  import oph_csr_pkg::*;
(
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  logic                            i_write,
  input  csr_addr_t                       i_write_address,
  input  csr_data_t                       i_write_data,
  input  csr_strb_t                       i_write_strobe,
  input  thresh_strobes_t                 i_thresh_strobe,
  input  thresh_data_t                    i_thresh_data,
  input  csr_data_t                       i_limit_map_data,
  input  csr_strb_t                       i_limit_map_strobe,
  input  logic                            i_write_decision,
  input  bank_t                           i_write_bank,
  output logic                            o_write_held,
  input  csr_slices_t                     i_read,
  input  csr_addr_t                       i_read_address,
  output csr_data_t                       o_read_data,
  input  logic            [NUM_BANKS-1:0] i_bank_busy,
  input  bank_t                           i_active_bank,
  input  logic                            i_swap_may_come,

  // Registers of both banks
  output logic        [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] o_class_en,
  output score_t      [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] o_thresh,
  output code_t       [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] o_code,
  output limit_maps_t                                                   o_limit_map
);

  // Write selects
  logic [NUM_BANKS-1:0][NUM_REGIONS-1:0] select_class_en;
  logic [NUM_BANKS-1:0][NUM_REGIONS-1:0] select_code;
  logic [NUM_BANKS-1:0][NUM_REGIONS-1:0] select_limit_map;
  logic [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] select_thresh;

  // Registers
  logic [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] class_en_r;
  code_t [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] code_r;
  score_t [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] thresh_r;
  limit_maps_t limit_map_r;

  // Read
  block_t read_block;
  row_t read_row;
  csr_data_t read_value;
  csr_data_t read_data_r;
  logic write_held;

  // Hold a write while its bank is inactive with events in flight
  // A write takes effect a cycle after its commit, and a swap accepted in the
  // commit cycle leaves the active bank inactive by then. The active bank is
  // therefore held too while the ingest reports that a swap can come: armed or
  // an arm checked now, with SWAP_SEQ equal to NEXT_SEQ.
  assign write_held = i_write_decision && i_bank_busy[i_write_bank] &&
      ((i_write_bank != i_active_bank) || i_swap_may_come);

  // Decode the write address
  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank_select
    localparam csr_addr_t BASE = csr_addr_t'(b) * BANK_OFFSET;
    for (genvar r = 0; r < NUM_REGIONS; r++) begin : gen_region_select
      assign select_class_en[b][r] =
          i_write && (i_write_address == BASE + OFFSET_CLASS_EN + csr_addr_t'(4 * r));
      assign select_code[b][r] =
          i_write && (i_write_address == BASE + OFFSET_CODE + csr_addr_t'(4 * r));
      assign select_limit_map[b][r] =
          i_write && (i_write_address == BASE + OFFSET_LIMIT_MAP + csr_addr_t'(4 * r));
      for (genvar c = 0; c < NUM_CLASSES; c++) begin : gen_class_select
        assign select_thresh[b][r][c] =
            i_write && (i_write_address == BASE + OFFSET_THRESH + csr_addr_t'(32 * r + 4 * c));
      end
    end
  end

  // Write the registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      class_en_r <= '1;
      code_r <= '0;
      thresh_r <= '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int r = 0; r < NUM_REGIONS; r++) begin
          limit_map_r[b][r] <= limit_map_reset();
        end
      end
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int r = 0; r < NUM_REGIONS; r++) begin
          if (select_class_en[b][r] && i_write_strobe[field_byte(CLASS_EN_ENABLE)]) begin
            class_en_r[b][r] <= i_write_data[CLASS_EN_ENABLE+:CLASS_EN_ENABLE_W];
          end
          // Write each byte under its own strobe, so that a strobe bit feeds one gate per
          // register rather than a select per bit
          for (int c = 0; c < NUM_CLASSES; c++) begin
            for (int i = 0; i < CODE_W; i++) begin
              if (select_code[b][r] && i_write_strobe[field_byte(c*CODE_FIELD_W+i)]) begin
                code_r[b][r][c][i] <= i_write_data[c*CODE_FIELD_W+i];
              end
            end
            for (int i = 0; i < LIMIT_MAP_FIELD_W; i++) begin
              if (select_limit_map[b][r] && i_limit_map_strobe[field_byte(
                      c*LIMIT_MAP_FIELD_W+i
                  )]) begin
                limit_map_r[b][r][c][i] <= i_limit_map_data[c*LIMIT_MAP_FIELD_W+i];
              end
            end
            for (int i = 0; i < THRESH_VALUE_W; i++) begin
              if (select_thresh[b][r][c] && i_thresh_strobe[b][r][field_byte(THRESH_VALUE+i)]) begin
                thresh_r[b][r][c][i] <= i_thresh_data[b][r][THRESH_VALUE+i];
              end
            end
          end
        end
      end
    end
  end

  // Select the read value within both banks
  assign read_block = i_read_address[BLOCK_LSB+:BLOCK_W];
  assign read_row   = i_read_address[ROW_LSB+:ROW_W];

  always_comb begin
    bank_t   bank;
    region_t region;
    class_t  class_index;

    bank = i_read_address[BANK_BIT];
    region = i_read_address[WORD_LSB+:REGION_W];
    class_index = '0;
    read_value = '0;
    case (read_block)
      BLOCK_DECISION, BLOCK_DECISION_1: begin
        case (read_row)
          ROW_CLASS_EN: read_value[CLASS_EN_ENABLE+:CLASS_EN_ENABLE_W] = class_en_r[bank][region];
          ROW_CODE: read_value = code_r[bank][region];
          ROW_LIMIT_MAP: read_value = limit_map_r[bank][region];
          default: read_value = '0;
        endcase
      end
      BLOCK_THRESH, BLOCK_THRESH_1: begin
        {region, class_index} = i_read_address[WORD_LSB+:REGION_W+CLASS_W];
        read_value = CSR_DATA_W'(thresh_r[bank][region][class_index]);
      end
      default: read_value = '0;
    endcase
  end

  // Register the read value, a slice per read enable copy
  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_read_slice
    always_ff @(posedge i_clk) begin
      if (i_read[s]) begin
        read_data_r[s*SLICE_W+:SLICE_W] <= read_value[s*SLICE_W+:SLICE_W];
      end
    end
  end

  // Outputs
  assign o_write_held = write_held;
  assign o_read_data = read_data_r;
  assign o_class_en = class_en_r;
  assign o_thresh = thresh_r;
  assign o_code = code_r;
  assign o_limit_map = limit_map_r;

  // Assertions
`ifndef SYNTHESIS
  logic [NUM_BANKS*NUM_REGIONS*(3+NUM_CLASSES)-1:0] selects;

  assign selects = {select_class_en, select_code, select_limit_map, select_thresh};

  one_select_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n)) $onehot0(selects))
  else $error("oph_csr_decision: one write selects two registers");

  // A held write never completes while its bank is inactive and busy, or may
  // become so in the cycle the write takes effect
  write_hold_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_write && i_write_decision |->
      !i_bank_busy[i_write_bank] || (i_write_bank == i_active_bank && !i_swap_may_come))
  else $error("oph_csr_decision: decision register written under events of its bank");

  // Every select is a decision register of the bank that the hold looked at
  select_bank_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      |selects |-> i_write_decision && i_write_bank == i_write_address[BANK_BIT])
  else $error("oph_csr_decision: write selected outside the decoded bank");

  // The limit map's fields sit where the register map puts them
  csr_data_t map_word;

  assign map_word = limit_map_r[0][0];

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : gen_field_check
    limit_map_fields_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        map_word[c*LIMIT_MAP_FIELD_W+LIMIT_MAP_BUCKET+:LIMIT_MAP_BUCKET_W] ==
        limit_map_r[0][0][c].bucket &&
        map_word[c*LIMIT_MAP_FIELD_W+LIMIT_MAP_NONE] == limit_map_r[0][0][c].none)
    else $error("oph_csr_decision: limit map field of class %0d out of place", c);
  end

  limit_map_reset_a :
  assert property (@(posedge i_clk) !i_rst_n |=> limit_map_r == {NUM_BANKS * NUM_REGIONS{
      LIMIT_MAP_RESET
  }})
  else $error("oph_csr_decision: limit map out of reset with another value");

  // A limit map write replaces the bytes of its strobes and keeps the others
  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_map_check
    for (genvar r = 0; r < NUM_REGIONS; r++) begin : gen_region_check
      limit_map_write_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
          i_rst_n && select_limit_map[b][r] |=> csr_data_t'(limit_map_r[b][r]) == $past(
          merge_bytes(csr_data_t'(limit_map_r[b][r]), i_limit_map_data, i_limit_map_strobe)
      ))
      else $error("oph_csr_decision: LIMIT_MAP[%0d] of bank %0d written wrong", r, b);
    end
  end

  // A bank with events in flight keeps its registers unless it is active with no swap due
  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_kept_check
    bank_kept_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        i_rst_n && i_bank_busy[b] && (i_active_bank != bank_t'(b) || i_swap_may_come) |=>
        $stable(
        {class_en_r[b], code_r[b], thresh_r[b], limit_map_r[b]}
    ))
    else $error("oph_csr_decision: registers of busy bank %0d changed", b);
  end
`endif

endmodule
