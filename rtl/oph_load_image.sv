// Model image parser

module oph_load_image
  import oph_pkg::*;
#(
    parameter int NUM_LANES = NUM_LANES_FULL
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_start,
    input  logic                                           i_beat_take,
    input  logic                                           i_beat_valid,
    input  logic          [                AXI_DATA_W-1:0] i_beat_data,
    input  logic          [                           1:0] i_beat_resp,
    output logic                                           o_beat_error,
    output logic                                           o_error_seen,
    output load_error_e                                    o_fetch_code,
    output logic          [                          31:0] o_crc,
    output logic                                           o_crc_done,
    output logic                                           o_write_pending,
    output logic                                           o_load_we,
    output load_section_e                                  o_load_section,
    output logic          [                   LEVEL_W-1:0] o_load_level,
    output model_addr_t                                    o_load_addr,
    output logic          [load_data_width(NUM_LANES)-1:0] o_load_data
);

  // Image geometry
  localparam int NODE_PARTS = node_vector_beats(NUM_LANES);
  localparam int LEAF_PARTS = leaf_vector_beats(NUM_LANES);
  localparam int IMAGE_BEATS = image_beats(NUM_LANES);
  localparam int LOAD_DATA_W = load_data_width(NUM_LANES);
  localparam int VECTOR_W = NODE_PARTS * AXI_DATA_W;
  localparam int PART_W = 3;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam int CRC_W = 32;

  // Load data field groups, one lane field each, with their own section selects
  localparam int FIELD_W = IMAGE_NODE_W;
  localparam int FIELD_GROUPS = (LOAD_DATA_W + FIELD_W - 1) / FIELD_W;

  // Vector part slices, each loaded by its own copy of the part enable
  localparam int SLICE_W = 8;
  localparam int PART_SLICES = AXI_DATA_W / SLICE_W;

  typedef enum logic [2:0] {
    PARSE_HEADER,
    PARSE_BIAS,
    PARSE_TAG,
    PARSE_NODE,
    PARSE_LEAF,
    PARSE_TRAILER,
    PARSE_PAD
  } parse_e;

  // Last node address of a level
  function automatic model_addr_t node_last_addr(input logic [LEVEL_W-1:0] level);
    return model_addr_t'((NUM_SLOTS << level) - 1);
  endfunction

  // Parser
  parse_e                                            parse_r;
  parse_e                                            parse_nxt;
  logic          [      PART_W-1:0]                  part_r;
  logic          [      PART_W-1:0]                  part_nxt;
  model_addr_t                                       index_r;
  model_addr_t                                       index_nxt;
  logic          [     LEVEL_W-1:0]                  level_r;
  logic          [     LEVEL_W-1:0]                  level_nxt;
  logic                                              part_last;
  logic                                              index_last;
  // The reserved header field is ignored by definition
  /* verilator lint_off UNUSEDSIGNAL */
  image_header_t                                     header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                              header_bad;
  logic                                              geometry_bad;
  load_error_e                                       beat_code;
  logic                                              beat_error;
  logic                                              crc_bad;
  logic                                              error_seen_r;
  load_error_e                                       fetch_code_r;
  logic                                              write_now;
  load_section_e                                     write_section;

  // Trailer and CRC
  logic                                              crc_valid;
  logic          [       CRC_W-1:0]                  crc_value;
  logic                                              trailer_seen_r;
  logic          [       CRC_W-1:0]                  trailer_crc_r;
  logic                                              crc_done_r;

  // Vector assembly
  logic          [  NODE_PARTS-1:0][PART_SLICES-1:0] part_load_r;
  logic          [  NODE_PARTS-1:0][ AXI_DATA_W-1:0] vector_r;
  logic          [    VECTOR_W-1:0]                  vector_flat;
  logic                                              write_valid_r;
  load_section_e                                     write_section_r;
  logic          [     LEVEL_W-1:0]                  write_level_r;
  model_addr_t                                       write_addr_r;

  // Load bus
  logic          [FIELD_GROUPS-1:0]                  select_node_r;
  logic          [FIELD_GROUPS-1:0]                  select_leaf_r;
  logic          [FIELD_GROUPS-1:0]                  select_word_r;
  logic          [ LOAD_DATA_W-1:0]                  node_field;
  logic          [ LOAD_DATA_W-1:0]                  leaf_field;
  logic          [ LOAD_DATA_W-1:0]                  word_field;
  logic          [ LOAD_DATA_W-1:0]                  load_data_nxt;
  logic                                              load_we_r;
  load_section_e                                     load_section_r;
  logic          [     LEVEL_W-1:0]                  load_level_r;
  model_addr_t                                       load_addr_r;
  logic          [ LOAD_DATA_W-1:0]                  load_data_r;

  // Check the header
  assign header = image_header_t'(i_beat_data);
  assign header_bad = (header.magic != IMAGE_MAGIC) || (header.version != IMAGE_VERSION);
  assign geometry_bad = (header.lanes != 8'(NUM_LANES)) || (header.slots != 8'(NUM_SLOTS))
      || (header.depth != 8'(DEPTH)) || (header.classes != 8'(NUM_CLASSES))
      || (header.regions != 8'(NUM_REGIONS)) || (header.beats != 32'(IMAGE_BEATS));

  // Classify beat errors, a read error first
  always_comb begin
    beat_code = LOAD_OK;
    if (i_beat_valid) begin
      if (i_beat_resp != RESP_OKAY) begin
        beat_code = LOAD_ERR_READ;
      end else if ((parse_r == PARSE_HEADER) && header_bad) begin
        beat_code = LOAD_ERR_HEADER;
      end else if ((parse_r == PARSE_HEADER) && geometry_bad) begin
        beat_code = LOAD_ERR_GEOMETRY;
      end
    end
  end

  assign beat_error = beat_code != LOAD_OK;

  // The trailer is compared a cycle after it arrives, when the CRC pipeline
  // holds every earlier beat. Any beat in the parser then comes after it.
  assign crc_bad = trailer_seen_r && (crc_value != trailer_crc_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      error_seen_r <= 1'b0;
    end else if (crc_bad || beat_error) begin
      error_seen_r <= 1'b1;
    end
  end

  // Keep the first fetch error of the image
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_code_r <= LOAD_OK;
    end else if (i_start) begin
      fetch_code_r <= LOAD_OK;
    end else if (!error_seen_r && crc_bad) begin
      fetch_code_r <= LOAD_ERR_CRC;
    end else if (!error_seen_r && beat_error) begin
      fetch_code_r <= beat_code;
    end
  end

  // Walk the image sections
  always_comb begin
    part_last  = 1'b1;
    index_last = 1'b1;
    case (parse_r)
      PARSE_BIAS: index_last = index_r == model_addr_t'(BIAS_BEATS - 1);
      PARSE_TAG: index_last = index_r == model_addr_t'(NUM_LANES - 1);
      PARSE_NODE: begin
        part_last  = part_r == PART_W'(NODE_PARTS - 1);
        index_last = index_r == node_last_addr(level_r);
      end
      PARSE_LEAF: begin
        part_last  = part_r == PART_W'(LEAF_PARTS - 1);
        index_last = index_r == model_addr_t'(LEAF_WORDS - 1);
      end
      default: ;
    endcase
  end

  always_comb begin
    parse_nxt = parse_r;
    part_nxt  = part_r;
    index_nxt = index_r;
    level_nxt = level_r;
    if (i_beat_valid) begin
      if (!part_last) begin
        part_nxt = part_r + PART_W'(1);
      end else begin
        part_nxt  = '0;
        index_nxt = index_last ? '0 : index_r + model_addr_t'(1);
        case (parse_r)
          PARSE_HEADER: parse_nxt = PARSE_BIAS;
          PARSE_BIAS: begin
            if (index_last) begin
              parse_nxt = PARSE_TAG;
            end
          end
          PARSE_TAG: begin
            if (index_last) begin
              parse_nxt = PARSE_NODE;
            end
          end
          PARSE_NODE: begin
            if (index_last) begin
              if (level_r == LEVEL_W'(DEPTH - 1)) begin
                parse_nxt = PARSE_LEAF;
                level_nxt = '0;
              end else begin
                level_nxt = level_r + LEVEL_W'(1);
              end
            end
          end
          PARSE_LEAF: begin
            if (index_last) begin
              parse_nxt = PARSE_TRAILER;
            end
          end
          PARSE_TRAILER: parse_nxt = PARSE_PAD;
          default: parse_nxt = PARSE_PAD;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      parse_r <= PARSE_HEADER;
      part_r  <= '0;
      index_r <= '0;
      level_r <= '0;
    end else begin
      parse_r <= parse_nxt;
      part_r  <= part_nxt;
      index_r <= index_nxt;
      level_r <= level_nxt;
    end
  end

  // Write a section beat or a finished vector, never after an error
  always_comb begin
    case (parse_r)
      PARSE_BIAS: write_section = SECTION_BIAS;
      PARSE_TAG: write_section = SECTION_TAG;
      PARSE_NODE: write_section = SECTION_NODE;
      default: write_section = SECTION_LEAF;
    endcase
  end

  assign write_now = i_beat_valid && part_last && !error_seen_r && !beat_error
      && (parse_r inside {PARSE_BIAS, PARSE_TAG, PARSE_NODE, PARSE_LEAF});

  // Compute the CRC over every beat before the trailer or the first failed beat
  assign crc_valid = i_beat_valid && !error_seen_r && !beat_error
      && (parse_r inside {PARSE_HEADER, PARSE_BIAS, PARSE_TAG, PARSE_NODE, PARSE_LEAF});

  oph_crc32 u_crc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_start),
      .i_valid(crc_valid),
      .i_data (i_beat_data),
      .o_crc  (crc_value)
  );

  // Capture the trailer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      trailer_seen_r <= 1'b0;
      crc_done_r     <= 1'b0;
    end else begin
      trailer_seen_r <= i_beat_valid && (parse_r == PARSE_TRAILER);
      if (trailer_seen_r) begin
        crc_done_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_valid && (parse_r == PARSE_TRAILER)) begin
      trailer_crc_r <= i_beat_data[CRC_W-1:0];
    end
  end

  // Assemble vectors
  // The part enables are decoded a cycle early from the beat and part that the intake and
  // the parser take next, so each slice of a part has a registered enable of its own.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_load_r <= '0;
    end else begin
      for (int part = 0; part < NODE_PARTS; part++) begin
        part_load_r[part] <= {PART_SLICES{i_beat_take && !i_start && (part_nxt == PART_W'(part))}};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int part = 0; part < NODE_PARTS; part++) begin
      for (int slice = 0; slice < PART_SLICES; slice++) begin
        if (part_load_r[part][slice]) begin
          vector_r[part][slice*SLICE_W+:SLICE_W] <= i_beat_data[slice*SLICE_W+:SLICE_W];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= write_now;
    end
  end

  always_ff @(posedge i_clk) begin
    write_section_r <= write_section;
    write_level_r   <= level_r;
    write_addr_r    <= index_r;
  end

  // Decode the section for every field group
  // Each group takes its own copy of the decoded section, so a select register drives no
  // more than one lane field.
  always_ff @(posedge i_clk) begin
    select_node_r <= {FIELD_GROUPS{write_section == SECTION_NODE}};
    select_leaf_r <= {FIELD_GROUPS{write_section == SECTION_LEAF}};
    select_word_r <= {FIELD_GROUPS{write_section inside {SECTION_BIAS, SECTION_TAG}}};
  end

  // Place each lane's data at the start of its 24-bit field, upper bits zero
  assign vector_flat = vector_r;

  always_comb begin
    node_field = '0;
    leaf_field = '0;
    word_field = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      node_field[lane*IMAGE_NODE_W+:NODE_DATA_W] = vector_flat[lane*IMAGE_NODE_W+:NODE_DATA_W];
      leaf_field[lane*IMAGE_NODE_W+:LEAF_W] = vector_flat[lane*LEAF_W+:LEAF_W];
    end
    word_field[AXI_DATA_W-1:0] = vector_r[0];
  end

  for (genvar g = 0; g < FIELD_GROUPS; g++) begin : gen_field_group
    localparam int LSB = g * FIELD_W;
    localparam int WIDTH = (LOAD_DATA_W - LSB < FIELD_W) ? LOAD_DATA_W - LSB : FIELD_W;

    assign load_data_nxt[LSB+:WIDTH] =
        ({WIDTH{select_node_r[g]}} & node_field[LSB+:WIDTH])
        | ({WIDTH{select_leaf_r[g]}} & leaf_field[LSB+:WIDTH])
        | ({WIDTH{select_word_r[g]}} & word_field[LSB+:WIDTH]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_we_r <= 1'b0;
    end else begin
      load_we_r <= write_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    load_section_r <= write_section_r;
    load_level_r   <= write_level_r;
    load_addr_r    <= write_addr_r;
    load_data_r    <= load_data_nxt;
  end

  // Drive the outputs
  assign o_beat_error = beat_error;
  assign o_error_seen = error_seen_r;
  assign o_fetch_code = fetch_code_r;
  assign o_crc = crc_value;
  assign o_crc_done = crc_done_r;
  assign o_write_pending = write_valid_r;
  assign o_load_we = load_we_r;
  assign o_load_section = load_section_r;
  assign o_load_level = load_level_r;
  assign o_load_addr = load_addr_r;
  assign o_load_data = load_data_r;

`ifndef SYNTHESIS
  // Load bus
  select_copies_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
    select_node_r == {FIELD_GROUPS{write_section_r == SECTION_NODE}}
      && select_leaf_r == {FIELD_GROUPS{write_section_r == SECTION_LEAF}}
      && select_word_r == {FIELD_GROUPS{write_section_r inside {SECTION_BIAS, SECTION_TAG}}});

  for (genvar part = 0; part < NODE_PARTS; part++) begin : gen_part_check
    part_load_copies_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      part_load_r[part] == {PART_SLICES{i_beat_valid && (part_r == PART_W'(part))}});
  end
`endif

endmodule
