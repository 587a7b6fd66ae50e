// Registered OR tree

module oph_any
  import oph_pkg::*;
#(
  parameter int WIDTH = 1,
  parameter int NUM_INPUTS = 1,
  parameter int LEAF_FANIN = 4,
  parameter int FANIN = 8,
  parameter int STAGES = 2
) (
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  logic [NUM_INPUTS-1:0][WIDTH-1:0] i_flags,
  output logic [     WIDTH-1:0]            o_flags
);

  localparam int ROOT_NODES = tree_nodes(STAGES, NUM_INPUTS, LEAF_FANIN, FANIN);

  if (STAGES < 1 || ROOT_NODES != 1) begin : gen_depth_check
    $error("oph_any: %0d inputs need more than %0d stages", NUM_INPUTS, STAGES);
  end

  for (genvar s = 1; s <= STAGES; s++) begin : gen_stage
    localparam int NODES = tree_nodes(s, NUM_INPUTS, LEAF_FANIN, FANIN);
    localparam int SPAN = tree_span(s, NUM_INPUTS, LEAF_FANIN, FANIN);
    localparam int CHILDREN = (s == 1) ? NUM_INPUTS
        : tree_nodes(s - 1, NUM_INPUTS, LEAF_FANIN, FANIN);
    localparam int CHILD_SPAN = (s == 1) ? 1 : tree_span(s - 1, NUM_INPUTS, LEAF_FANIN, FANIN);
    localparam int PER_NODE = SPAN / CHILD_SPAN;

    logic [WIDTH-1:0] flags_r[NODES];

    for (genvar n = 0; n < NODES; n++) begin : gen_node
      localparam int FIRST = n * PER_NODE;
      localparam int LAST = (FIRST + PER_NODE < CHILDREN) ? FIRST + PER_NODE - 1 : CHILDREN - 1;

      logic [WIDTH-1:0] child_flags[FIRST:LAST];
      logic [WIDTH-1:0] any;

      // Take the inputs, or the nodes of the stage before
      for (genvar c = FIRST; c <= LAST; c++) begin : gen_child
        if (s == 1) begin : gen_source
          assign child_flags[c] = i_flags[c];
        end else begin : gen_source
          assign child_flags[c] = gen_stage[s-1].flags_r[c];
        end
      end

      always_comb begin
        any = '0;
        for (int c = FIRST; c <= LAST; c++) begin
          any = any | child_flags[c];
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          flags_r[n] <= '0;
        end else begin
          flags_r[n] <= any;
        end
      end
    end
  end

  assign o_flags = gen_stage[STAGES].flags_r[0];

  // Checks
`ifndef SYNTHESIS
  logic [STAGES-1:0] settled_r;
  logic [ WIDTH-1:0] all_flags;
  logic [ WIDTH-1:0] all_flags_r[STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= '0;
    end else begin
      settled_r <= (settled_r << 1) | STAGES'(1);
    end
  end

  // OR the inputs directly and delay the result by the stages of the tree
  always_comb begin
    all_flags = '0;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      all_flags = all_flags | i_flags[i];
    end
  end

  always_ff @(posedge i_clk) begin
    all_flags_r[0] <= all_flags;
    for (int s = 1; s < STAGES; s++) begin
      all_flags_r[s] <= all_flags_r[s-1];
    end
  end

  any_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && settled_r[STAGES-1] |-> o_flags === all_flags_r[STAGES-1])
  else $error("oph_any: flags differ from the OR of the inputs %0d cycles before", STAGES);
`endif

endmodule
