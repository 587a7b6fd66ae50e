// One-read one-write RAM wrapper

module oph_ram_1r1w #(
  parameter int WORDS = 128,
  parameter int WIDTH = 128,
  parameter int FLOP_LIMIT_BITS = 4096
) (
  input  logic                     i_clk,
  input  logic                     i_read_enable,
  input  logic [$clog2(WORDS)-1:0] i_read_address,
  output logic [        WIDTH-1:0] o_read_data,
  input  logic                     i_write_enable,
  input  logic [$clog2(WORDS)-1:0] i_write_address,
  input  logic [        WIDTH-1:0] i_write_data
);

  typedef enum int {
    MAP_FLOPS,
    MAP_32X46,
    MAP_128X64,
    MAP_NONE
  } mapping_e;

  // Macro choice
  // Register files are placed side by side for width and never stacked for depth. The
  // shallow register file serves arrays of up to 32 words.
  localparam int MAX_COLUMNS = 4;
  localparam int BITS = WORDS * WIDTH;
  localparam mapping_e MAPPING =
      (BITS <= FLOP_LIMIT_BITS) ? MAP_FLOPS :
      (WORDS <= 32 && WIDTH <= MAX_COLUMNS * 46) ? MAP_32X46 :
      (WORDS <= 128 && WIDTH <= MAX_COLUMNS * 64) ? MAP_128X64 : MAP_NONE;

  // Tile geometry
  localparam int TILE_WORDS = (MAPPING == MAP_32X46) ? 32 : (MAPPING == MAP_128X64) ? 128 : WORDS;
  localparam int TILE_WIDTH = (MAPPING == MAP_32X46) ? 46 : (MAPPING == MAP_128X64) ? 64 : WIDTH;
  localparam int TILE_ADDR_W = $clog2(TILE_WORDS);
  localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;

  if (WORDS < 2) begin : gen_size_check
    $error("oph_ram_1r1w: WORDS must be at least 2, got %0d", WORDS);
  end

  if (MAPPING == MAP_NONE) begin : gen_mapping_check
    $error("oph_ram_1r1w: no macro mapping for %0d x %0d bits", WORDS, WIDTH);
  end

  logic [TILE_ADDR_W-1:0] tile_read_address;
  logic [TILE_ADDR_W-1:0] tile_write_address;
  logic [COLUMNS*TILE_WIDTH-1:0] tile_write_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read bits above WIDTH are tied off at the write side and never used.
  logic [COLUMNS*TILE_WIDTH-1:0] tile_read_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Widen address and data to the tiles
  assign tile_read_address = TILE_ADDR_W'(i_read_address);
  assign tile_write_address = TILE_ADDR_W'(i_write_address);
  assign tile_write_data = (COLUMNS * TILE_WIDTH)'(i_write_data);
  assign o_read_data = tile_read_data[WIDTH-1:0];

  // Tiles
  for (genvar c = 0; c < COLUMNS; c++) begin : gen_column
    if (MAPPING == MAP_32X46) begin : gen_tile
      fakeregfile_32x46 u_array (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_read_enable),
        .wen_in   (i_write_enable),
        .raddr_in (tile_read_address),
        .waddr_in (tile_write_address),
        .wdata_in (tile_write_data[c*TILE_WIDTH+:TILE_WIDTH]),
        .wmask_in ({TILE_WIDTH{1'b1}}),
        .rdata_out(tile_read_data[c*TILE_WIDTH+:TILE_WIDTH])
      );
    end else if (MAPPING == MAP_128X64) begin : gen_tile
      fakeregfile_128x64 u_array (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_read_enable),
        .wen_in   (i_write_enable),
        .raddr_in (tile_read_address),
        .waddr_in (tile_write_address),
        .wdata_in (tile_write_data[c*TILE_WIDTH+:TILE_WIDTH]),
        .wmask_in ({TILE_WIDTH{1'b1}}),
        .rdata_out(tile_read_data[c*TILE_WIDTH+:TILE_WIDTH])
      );
    end else begin : gen_tile
      oph_ram_flops #(
        .WORDS(TILE_WORDS),
        .WIDTH(TILE_WIDTH)
      ) u_array (
        .i_clk          (i_clk),
        .i_read_enable  (i_read_enable),
        .i_read_address (tile_read_address),
        .o_read_data    (tile_read_data[c*TILE_WIDTH+:TILE_WIDTH]),
        .i_write_enable (i_write_enable),
        .i_write_address(tile_write_address),
        .i_write_data   (tile_write_data[c*TILE_WIDTH+:TILE_WIDTH])
      );
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off UNUSEDSIGNAL */
  // Backdoor arguments are int, wider than the arrays they index.

  // Backdoor access for the testbench
  // Every mapping keeps its storage at gen_column[c].gen_tile.u_array.memory. Bits are
  // moved one at a time so that the access has the same type whatever the tile, and
  // columns past the last fold onto column 0 so that each path exists.
  localparam int COLUMN_1 = (COLUMNS > 1) ? 1 : 0;
  localparam int COLUMN_2 = (COLUMNS > 2) ? 2 : 0;
  localparam int COLUMN_3 = (COLUMNS > 3) ? 3 : 0;

  function automatic logic peek_bit(input int address, input int bit_index);
    int index;
    index = bit_index % TILE_WIDTH;
    case (bit_index / TILE_WIDTH)
      0: return gen_column[0].gen_tile.u_array.memory[address][index];
      1: return gen_column[COLUMN_1].gen_tile.u_array.memory[address][index];
      2: return gen_column[COLUMN_2].gen_tile.u_array.memory[address][index];
      3: return gen_column[COLUMN_3].gen_tile.u_array.memory[address][index];
      default: return 1'bx;
    endcase
  endfunction

  task automatic poke_bit(input int address, input int bit_index, input logic value);
    int index;
    index = bit_index % TILE_WIDTH;
    case (bit_index / TILE_WIDTH)
      0: gen_column[0].gen_tile.u_array.memory[address][index] = value;
      1: gen_column[COLUMN_1].gen_tile.u_array.memory[address][index] = value;
      2: gen_column[COLUMN_2].gen_tile.u_array.memory[address][index] = value;
      3: gen_column[COLUMN_3].gen_tile.u_array.memory[address][index] = value;
      default: ;
    endcase
  endtask

  function automatic bit backdoor_in_range(input int address);
    if (address < 0 || address >= WORDS) begin
      $error("oph_ram_1r1w: backdoor address %0d outside %0d words", address, WORDS);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic [WIDTH-1:0] backdoor_read(input int address);
    logic [WIDTH-1:0] word;
    word = 'x;
    if (backdoor_in_range(address)) begin
      for (int b = 0; b < WIDTH; b++) begin
        word[b] = peek_bit(address, b);
      end
    end
    return word;
  endfunction

  task automatic backdoor_write(input int address, input logic [WIDTH-1:0] data);
    if (backdoor_in_range(address)) begin
      for (int b = 0; b < COLUMNS * TILE_WIDTH; b++) begin
        poke_bit(address, b, (b < WIDTH) ? data[b] : 1'b0);
      end
    end
  endtask

  task automatic backdoor_flip(input int address, input int bit_index);
    if (bit_index < 0 || bit_index >= WIDTH) begin
      $error("oph_ram_1r1w: backdoor bit %0d outside %0d bits", bit_index, WIDTH);
    end else if (backdoor_in_range(address)) begin
      poke_bit(address, bit_index, ~peek_bit(address, bit_index));
    end
  endtask
  /* verilator lint_on UNUSEDSIGNAL */
`endif

  // Assertions
  if (WORDS != 2 ** $clog2(WORDS)) begin : gen_address_check
    assert property (@(posedge i_clk) i_read_enable |-> 32'(i_read_address) < WORDS)
    else $error("oph_ram_1r1w: read address %0d outside %0d words", i_read_address, WORDS);
    assert property (@(posedge i_clk) i_write_enable |-> 32'(i_write_address) < WORDS)
    else $error("oph_ram_1r1w: write address %0d outside %0d words", i_write_address, WORDS);
  end

endmodule
