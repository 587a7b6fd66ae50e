// Single-port RAM wrapper

module oph_ram_sp #(
  parameter int WORDS = 64,
  parameter int WIDTH = 24,
  parameter int FLOP_LIMIT_BITS = oph_pkg::MODEL_RAM_FLOP_LIMIT
) (
  input  logic                     i_clk,
  input  logic                     i_enable,
  input  logic                     i_write,
  input  logic [$clog2(WORDS)-1:0] i_address,
  input  logic [        WIDTH-1:0] i_write_data,
  output logic [        WIDTH-1:0] o_read_data
);

  typedef enum int {
    MAP_FLOPS,
    MAP_256X32,
    MAP_2048X39,
    MAP_NONE
  } mapping_e;

  // Macro choice
  // The first macro that holds a word and the whole array within its row limit is taken.
  localparam int MAX_ROWS = 4;
  localparam int BITS = WORDS * WIDTH;
  localparam mapping_e MAPPING =
      (BITS <= FLOP_LIMIT_BITS) ? MAP_FLOPS :
      (WIDTH <= 32 && WORDS <= MAX_ROWS * 256) ? MAP_256X32 :
      (WIDTH <= 39 && WORDS <= MAX_ROWS * 2048) ? MAP_2048X39 : MAP_NONE;

  // Tile geometry
  localparam int TILE_WORDS =
      (MAPPING == MAP_256X32) ? 256 :
      (MAPPING == MAP_2048X39) ? 2048 : WORDS;
  localparam int TILE_WIDTH = (MAPPING == MAP_256X32) ? 32 : (MAPPING == MAP_2048X39) ? 39 : WIDTH;
  localparam int TILE_ADDR_W = $clog2(TILE_WORDS);
  localparam int ROWS = (WORDS + TILE_WORDS - 1) / TILE_WORDS;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  // Copies of the read row, each steering a slice of the word
  localparam int ROW_SLICE = 8;

  if (WORDS < 2) begin : gen_size_check
    $error("oph_ram_sp: WORDS must be at least 2, got %0d", WORDS);
  end

  if (MAPPING == MAP_NONE) begin : gen_mapping_check
    $error("oph_ram_sp: no macro mapping for %0d x %0d bits", WORDS, WIDTH);
  end

  logic [ROW_W-1:0] row;
  logic [TILE_ADDR_W-1:0] tile_address;
  logic [TILE_WIDTH-1:0] tile_write_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read bits above WIDTH are tied off at the write side and never used.
  logic [TILE_WIDTH-1:0] tile_read_data[ROWS];
  /* verilator lint_on UNUSEDSIGNAL */

  // Split the address into row and tile address
  assign tile_address = TILE_ADDR_W'(i_address);
  assign tile_write_data = TILE_WIDTH'(i_write_data);

  // Register the row of a read so that the select follows the macro output
  // The wrapper has no reset, and the row copies hold only read steering, so their reset is
  // tied off.
  if (ROWS > 1) begin : gen_row_select
    logic [ROWS-1:0][WIDTH-1:0] row_data;
    logic read_load;

    assign row = i_address[TILE_ADDR_W+:ROW_W];
    assign read_load = i_enable && !i_write;

    for (genvar r = 0; r < ROWS; r++) begin : gen_row_data
      assign row_data[r] = tile_read_data[r][WIDTH-1:0];
    end

    oph_slice_mux #(
      .WIDTH(WIDTH),
      .SLICE(ROW_SLICE),
      .WAYS (ROWS)
    ) u_row_select (
      .i_clk         (i_clk),
      .i_rst_n       (1'b1),
      .i_select_load (read_load),
      .i_select_early(row),
      .i_data        (row_data),
      .o_data        (o_read_data)
    );
  end else begin : gen_row_select
    assign row = '0;
    assign o_read_data = tile_read_data[0][WIDTH-1:0];
  end

  // Tiles
  for (genvar r = 0; r < ROWS; r++) begin : gen_row
    logic chip_enable;

    assign chip_enable = i_enable && (row == ROW_W'(r));

    if (MAPPING == MAP_256X32) begin : gen_tile
      fakeram7_256x32 u_array (
        .clk    (i_clk),
        .ce_in  (chip_enable),
        .we_in  (i_write),
        .addr_in(tile_address),
        .wd_in  (tile_write_data),
        .rd_out (tile_read_data[r])
      );
    end else if (MAPPING == MAP_2048X39) begin : gen_tile
      fakeram7_2048x39 u_array (
        .clk    (i_clk),
        .ce_in  (chip_enable),
        .we_in  (i_write),
        .addr_in(tile_address),
        .wd_in  (tile_write_data),
        .rd_out (tile_read_data[r])
      );
    end else begin : gen_tile
      oph_ram_flops #(
        .WORDS(TILE_WORDS),
        .WIDTH(TILE_WIDTH)
      ) u_array (
        .i_clk          (i_clk),
        .i_read_enable  (chip_enable && !i_write),
        .i_read_address (tile_address),
        .o_read_data    (tile_read_data[r]),
        .i_write_enable (chip_enable && i_write),
        .i_write_address(tile_address),
        .i_write_data   (tile_write_data)
      );
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off UNUSEDSIGNAL */
  // Backdoor arguments are int, wider than the arrays they index.

  // Backdoor access for the testbench
  // Every mapping keeps its storage at gen_row[r].gen_tile.u_array.memory. Bits are moved
  // one at a time so that the access has the same type whatever the tile, and rows past
  // the last fold onto row 0 so that each path exists.
  localparam int ROW_1 = (ROWS > 1) ? 1 : 0;
  localparam int ROW_2 = (ROWS > 2) ? 2 : 0;
  localparam int ROW_3 = (ROWS > 3) ? 3 : 0;

  function automatic logic peek_bit(input int address, input int bit_index);
    int index;
    index = address % TILE_WORDS;
    case (address / TILE_WORDS)
      0: return gen_row[0].gen_tile.u_array.memory[index][bit_index];
      1: return gen_row[ROW_1].gen_tile.u_array.memory[index][bit_index];
      2: return gen_row[ROW_2].gen_tile.u_array.memory[index][bit_index];
      3: return gen_row[ROW_3].gen_tile.u_array.memory[index][bit_index];
      default: return 1'bx;
    endcase
  endfunction

  task automatic poke_bit(input int address, input int bit_index, input logic value);
    int index;
    index = address % TILE_WORDS;
    case (address / TILE_WORDS)
      0: gen_row[0].gen_tile.u_array.memory[index][bit_index] = value;
      1: gen_row[ROW_1].gen_tile.u_array.memory[index][bit_index] = value;
      2: gen_row[ROW_2].gen_tile.u_array.memory[index][bit_index] = value;
      3: gen_row[ROW_3].gen_tile.u_array.memory[index][bit_index] = value;
      default: ;
    endcase
  endtask

  function automatic bit backdoor_in_range(input int address);
    if (address < 0 || address >= WORDS) begin
      $error("oph_ram_sp: backdoor address %0d outside %0d words", address, WORDS);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic [WIDTH-1:0] backdoor_read(input int address);
    logic [WIDTH-1:0] word;
    word = 'x;
    if (backdoor_in_range(address)) begin
      for (int position = 0; position < WIDTH; position++) begin
        word[position] = peek_bit(address, position);
      end
    end
    return word;
  endfunction

  task automatic backdoor_write(input int address, input logic [WIDTH-1:0] data);
    if (backdoor_in_range(address)) begin
      for (int position = 0; position < TILE_WIDTH; position++) begin
        poke_bit(address, position, (position < WIDTH) ? data[position] : 1'b0);
      end
    end
  endtask

  task automatic backdoor_flip(input int address, input int bit_index);
    if (bit_index < 0 || bit_index >= WIDTH) begin
      $error("oph_ram_sp: backdoor bit %0d outside %0d bits", bit_index, WIDTH);
    end else if (backdoor_in_range(address)) begin
      poke_bit(address, bit_index, ~peek_bit(address, bit_index));
    end
  endtask
  /* verilator lint_on UNUSEDSIGNAL */
`endif

  // Assertions
  if (WORDS != 2 ** $clog2(WORDS)) begin : gen_address_check
    assert property (@(posedge i_clk) i_enable |-> 32'(i_address) < WORDS)
    else $error("oph_ram_sp: address %0d outside %0d words", i_address, WORDS);
  end

endmodule
