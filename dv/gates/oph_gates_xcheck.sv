// Control output X check

module oph_gates_xcheck #(
  parameter int CONTROLS = 12,
  parameter int REPORT_LIMIT = 20
) (
  input logic                i_clk,
  input logic                i_rst_n,
  input logic [CONTROLS-1:0] i_control
);

  localparam string NAMES[CONTROLS] = '{
    "o_feat_tready",
    "o_ch2_tready",
    "o_trig_valid",
    "o_rec_tvalid",
    "o_dram_arvalid",
    "o_dram_rready",
    "o_csr_awready",
    "o_csr_wready",
    "o_csr_arready",
    "o_csr_bvalid",
    "o_csr_rvalid",
    "o_irq"
  };

  longint cycle = 0;
  longint reset_cycle = -1;
  longint release_cycle = -1;
  longint unknown_cycles = 0;
  longint first_unknown = -1;
  logic   reset_edge_seen = 1'b0;
  logic   reset_sampled = 1'b0;

  // Check every control output from the cycle after the first reset edge
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (reset_edge_seen) begin
      if ($isunknown(i_control)) begin
        unknown_cycles++;
        if (first_unknown < 0) first_unknown = cycle;
        if (unknown_cycles <= REPORT_LIMIT) begin
          for (int i = 0; i < CONTROLS; i++) begin
            if ($isunknown(i_control[i])) begin
              $error("gates: %s is %b at cycle %0d (%s)", NAMES[i], i_control[i], cycle,
                     reset_sampled ? "after reset" : "in reset");
            end
          end
        end
      end
    end

    // Note the first reset edge and the release
    // The outputs seen at the first edge show that the netlist starts from X.
    if (cycle == 0) begin
      $display("gates: %0d of %0d control outputs unknown before the first edge",
               $countbits(i_control, 1'bx), CONTROLS);
    end
    if (!reset_edge_seen && i_rst_n === 1'b0) begin
      reset_edge_seen <= 1'b1;
      reset_cycle <= cycle;
      $display("gates: first reset edge at cycle %0d", cycle);
    end
    if (reset_edge_seen && i_rst_n === 1'b1 && !reset_sampled && release_cycle < 0) begin
      release_cycle <= cycle;
      $display("gates: reset released at cycle %0d", cycle);
    end
    reset_sampled <= i_rst_n === 1'b1;
  end

  // Report the result
  final begin
    if (!reset_edge_seen) begin
      $display("X CHECK FAILED: no reset edge seen");
    end else if (unknown_cycles != 0) begin
      $display("X CHECK FAILED: control outputs unknown in %0d cycles, first at cycle %0d",
               unknown_cycles, first_unknown);
    end else begin
      $display("X CHECK PASSED: %0d control outputs known in each of %0d cycles after cycle %0d",
               CONTROLS, cycle - reset_cycle - 1, reset_cycle);
    end
  end

endmodule
