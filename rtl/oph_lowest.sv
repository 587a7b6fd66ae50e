// Registered tree that finds the lowest valid input

module oph_lowest
  import oph_pkg::*;
#(
  parameter int WIDTH = 1,
  parameter int NUM_INPUTS = 1,
  parameter int LEAF_FANIN = 4,
  parameter int FANIN = 8,
  parameter int STAGES = 2,
  parameter int INDEX_W = (NUM_INPUTS > 1) ? $clog2(NUM_INPUTS) : 1
) (
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  logic [NUM_INPUTS-1:0]            i_valid,
  input  logic [NUM_INPUTS-1:0][WIDTH-1:0] i_data,
  output logic                             o_valid,
  output logic [   INDEX_W-1:0]            o_index,
  output logic [     WIDTH-1:0]            o_data
);

  localparam int ROOT_NODES = tree_nodes(STAGES, NUM_INPUTS, LEAF_FANIN, FANIN);

  if (STAGES < 1 || ROOT_NODES != 1) begin : gen_depth_check
    $error("oph_lowest: %0d inputs need more than %0d stages", NUM_INPUTS, STAGES);
  end

  if (NUM_INPUTS > (1 << INDEX_W)) begin : gen_index_check
    $error("oph_lowest: %0d index bits cannot name %0d inputs", INDEX_W, NUM_INPUTS);
  end

  // A node holds the index relative to its first input, so that no register keeps the
  // constant upper bits that name the node itself
  for (genvar s = 1; s <= STAGES; s++) begin : gen_stage
    localparam int NODES = tree_nodes(s, NUM_INPUTS, LEAF_FANIN, FANIN);
    localparam int SPAN = tree_span(s, NUM_INPUTS, LEAF_FANIN, FANIN);
    localparam int CHILDREN = (s == 1) ? NUM_INPUTS
        : tree_nodes(s - 1, NUM_INPUTS, LEAF_FANIN, FANIN);
    localparam int CHILD_SPAN = (s == 1) ? 1 : tree_span(s - 1, NUM_INPUTS, LEAF_FANIN, FANIN);
    localparam int PER_NODE = SPAN / CHILD_SPAN;
    localparam int COVERED = (SPAN < NUM_INPUTS) ? SPAN : NUM_INPUTS;
    localparam int RELATIVE_W = (COVERED > 1) ? $clog2(COVERED) : 1;

    logic valid_r[NODES];
    logic [RELATIVE_W-1:0] index_r[NODES];
    logic [WIDTH-1:0] data_r[NODES];

    for (genvar n = 0; n < NODES; n++) begin : gen_node
      localparam int FIRST = n * PER_NODE;
      localparam int LAST = (FIRST + PER_NODE < CHILDREN) ? FIRST + PER_NODE - 1 : CHILDREN - 1;

      logic child_valid[FIRST:LAST];
      logic [RELATIVE_W-1:0] child_index[FIRST:LAST];
      logic [WIDTH-1:0] child_data[FIRST:LAST];
      logic any;
      logic [RELATIVE_W-1:0] index;
      logic [WIDTH-1:0] data;

      // Take the inputs, or the nodes of the stage before
      for (genvar c = FIRST; c <= LAST; c++) begin : gen_child
        if (s == 1) begin : gen_source
          assign child_valid[c] = i_valid[c];
          assign child_index[c] = RELATIVE_W'(c - FIRST);
          assign child_data[c]  = i_data[c];
        end else begin : gen_source
          assign child_valid[c] = gen_stage[s-1].valid_r[c];
          assign child_index[c] = RELATIVE_W'((c - FIRST) * CHILD_SPAN)
              + RELATIVE_W'(gen_stage[s-1].index_r[c]);
          assign child_data[c]  = gen_stage[s-1].data_r[c];
        end
      end

      // Pick the lowest valid child
      always_comb begin
        any   = 1'b0;
        index = child_index[FIRST];
        data  = child_data[FIRST];
        for (int c = LAST; c >= FIRST; c--) begin
          if (child_valid[c]) begin
            any   = 1'b1;
            index = child_index[c];
            data  = child_data[c];
          end
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          valid_r[n] <= 1'b0;
        end else begin
          valid_r[n] <= any;
        end
      end

      always_ff @(posedge i_clk) begin
        index_r[n] <= index;
        data_r[n]  <= data;
      end
    end
  end

  assign o_valid = gen_stage[STAGES].valid_r[0];
  assign o_index = INDEX_W'(gen_stage[STAGES].index_r[0]);
  assign o_data  = gen_stage[STAGES].data_r[0];

  // Checks
`ifndef SYNTHESIS
  logic [STAGES-1:0] settled_r;
  logic any_valid;
  logic [INDEX_W-1:0] lowest_index;
  logic [WIDTH-1:0] lowest_data;
  logic any_valid_r[STAGES];
  logic [INDEX_W-1:0] lowest_index_r[STAGES];
  logic [WIDTH-1:0] lowest_data_r[STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= '0;
    end else begin
      settled_r <= (settled_r << 1) | STAGES'(1);
    end
  end

  // Find the lowest valid input directly and delay it by the stages of the tree
  always_comb begin
    any_valid = 1'b0;
    lowest_index = '0;
    lowest_data = i_data[0];
    for (int i = NUM_INPUTS - 1; i >= 0; i--) begin
      if (i_valid[i]) begin
        any_valid = 1'b1;
        lowest_index = INDEX_W'(i);
        lowest_data = i_data[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    any_valid_r[0] <= any_valid;
    lowest_index_r[0] <= lowest_index;
    lowest_data_r[0] <= lowest_data;
    for (int s = 1; s < STAGES; s++) begin
      any_valid_r[s] <= any_valid_r[s-1];
      lowest_index_r[s] <= lowest_index_r[s-1];
      lowest_data_r[s] <= lowest_data_r[s-1];
    end
  end

  valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && settled_r[STAGES-1] |-> o_valid === any_valid_r[STAGES-1])
  else $error("oph_lowest: valid differs from the inputs %0d cycles before", STAGES);

  lowest_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && settled_r[STAGES-1] && (o_valid === 1'b1)
      |-> o_index === lowest_index_r[STAGES-1] && o_data === lowest_data_r[STAGES-1])
  else $error("oph_lowest: output is not the lowest valid input of %0d cycles before", STAGES);
`endif

endmodule
