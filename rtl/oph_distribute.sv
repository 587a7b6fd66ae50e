// Registered distribution tree

module oph_distribute
  import oph_pkg::*;
#(
  parameter int WIDTH = 1,
  parameter int NUM_OUTPUTS = 1,
  parameter int LEAF_FANOUT = 4,
  parameter int FANOUT = 8,
  parameter int STAGES = 2,
  parameter bit SLICED = 1'b0,
  parameter logic [WIDTH-1:0] RESET_MASK = '0,
  localparam int INPUT_W = SLICED ? NUM_OUTPUTS * WIDTH : WIDTH
) (
  input  logic                              i_clk,
  input  logic                              i_rst_n,
  input  logic [    INPUT_W-1:0]            i_data,
  output logic [NUM_OUTPUTS-1:0][WIDTH-1:0] o_data
);

  localparam int ROOT_NODES = tree_nodes(STAGES, NUM_OUTPUTS, LEAF_FANOUT, FANOUT);

  if (STAGES < 1 || ROOT_NODES != 1) begin : gen_depth_check
    $error("oph_distribute: %0d outputs need more than %0d stages", NUM_OUTPUTS, STAGES);
  end

  if (LEAF_FANOUT < 1 || FANOUT < 1) begin : gen_shape_check
    $error("oph_distribute: fanouts %0d and %0d cannot build a tree", LEAF_FANOUT, FANOUT);
  end

  if (SLICED) begin : gen_sliced
    // Each output's slice has its own registers, one per stage, along the same tree
    logic [NUM_OUTPUTS-1:0][WIDTH-1:0] slice_r[STAGES];

    always_ff @(posedge i_clk) begin
      for (int o = 0; o < NUM_OUTPUTS; o++) begin
        slice_r[0][o] <= i_data[o*WIDTH+:WIDTH] & ~({WIDTH{!i_rst_n}} & RESET_MASK);
        for (int s = 1; s < STAGES; s++) begin
          slice_r[s][o] <= slice_r[s-1][o] & ~({WIDTH{!i_rst_n}} & RESET_MASK);
        end
      end
    end

    assign o_data = slice_r[STAGES-1];
  end else begin : gen_broadcast
    // Copy the word once per node, each node fed by its parent. Stage s sits at height
    // STAGES + 1 - s, so stage STAGES drives the outputs.
    for (genvar s = 1; s <= STAGES; s++) begin : gen_stage
      localparam int HEIGHT = STAGES + 1 - s;
      localparam int NODES = tree_nodes(HEIGHT, NUM_OUTPUTS, LEAF_FANOUT, FANOUT);

      logic [WIDTH-1:0] node_r[NODES];

      for (genvar n = 0; n < NODES; n++) begin : gen_node
        logic [WIDTH-1:0] source;

        if (s == 1) begin : gen_source
          assign source = i_data;
        end else begin : gen_source
          localparam int PARENT = n * tree_span(HEIGHT, NUM_OUTPUTS, LEAF_FANOUT, FANOUT)
              / tree_span(HEIGHT + 1, NUM_OUTPUTS, LEAF_FANOUT, FANOUT);

          assign source = gen_stage[s-1].node_r[PARENT];
        end

        always_ff @(posedge i_clk) begin
          node_r[n] <= source & ~({WIDTH{!i_rst_n}} & RESET_MASK);
        end
      end
    end

    for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : gen_output
      assign o_data[o] = gen_stage[STAGES].node_r[o/LEAF_FANOUT];
    end
  end

  // Checks
`ifndef SYNTHESIS
  logic [ STAGES-1:0] settled_r;
  logic [INPUT_W-1:0] input_history_r[STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= '0;
    end else begin
      settled_r <= (settled_r << 1) | STAGES'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    input_history_r[0] <= i_data;
    for (int s = 1; s < STAGES; s++) begin
      input_history_r[s] <= input_history_r[s-1];
    end
  end

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : gen_output_check
    logic [WIDTH-1:0] input_slice;

    if (SLICED) begin : gen_slice
      assign input_slice = input_history_r[STAGES-1][o*WIDTH+:WIDTH];
    end else begin : gen_slice
      assign input_slice = input_history_r[STAGES-1];
    end

    delay_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        i_rst_n && settled_r[STAGES-1] |-> o_data[o] === input_slice)
    else $error("oph_distribute: output %0d differs from the input %0d cycles before", o, STAGES);
  end
`endif

endmodule
