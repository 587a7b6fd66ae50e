// Flat view of FIFO storage

module oph_formal_storage #(
  parameter int DEPTH = 16,
  parameter int WIDTH = 8
) (
  input logic [WIDTH-1:0] i_storage[DEPTH]
);

  logic [DEPTH*WIDTH-1:0] flat;

  // Pack the words so that a wrapper can index them
  for (genvar index = 0; index < DEPTH; index++) begin : gen_word
    assign flat[index*WIDTH+:WIDTH] = i_storage[index];
  end

endmodule

bind oph_fifo oph_formal_storage #(
  .DEPTH(DEPTH),
  .WIDTH(WIDTH)
) u_formal_view (.i_storage(storage_r));
