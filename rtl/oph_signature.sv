// Readback signature register

module oph_signature #(
  parameter int WIDTH = 24,
  localparam int SIGNATURE_W = 32
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic                   i_clear,
  input  logic                   i_update,
  input  logic [      WIDTH-1:0] i_data,
  output logic [SIGNATURE_W-1:0] o_signature
);

  // The register is a MISR over x^32 + x^22 + x^2 + x + 1, a maximal-length polynomial, so the
  // position of every word in the stream changes the signature.
  localparam logic [SIGNATURE_W-1:0] POLYNOMIAL = 32'h0040_0007;
  localparam logic [SIGNATURE_W-1:0] SEED = 32'hFFFF_FFFF;
  localparam int CHUNKS = (WIDTH + SIGNATURE_W - 1) / SIGNATURE_W;

  logic [CHUNKS*SIGNATURE_W-1:0] padded;
  logic [SIGNATURE_W-1:0] folded;
  logic [SIGNATURE_W-1:0] shifted;
  logic [SIGNATURE_W-1:0] signature_r;

  // Fold wide words into one signature width
  assign padded = (CHUNKS * SIGNATURE_W)'(i_data);

  always_comb begin
    folded = '0;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      folded = folded ^ padded[chunk*SIGNATURE_W+:SIGNATURE_W];
    end
  end

  // Step the register and add the word
  assign shifted = {signature_r[SIGNATURE_W-2:0], 1'b0}
      ^ (POLYNOMIAL & {SIGNATURE_W{signature_r[SIGNATURE_W-1]}});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      signature_r <= SEED;
    end else if (i_update) begin
      signature_r <= shifted ^ folded;
    end
  end

  assign o_signature = signature_r;

  // Checks
`ifndef SYNTHESIS
  no_update_on_clear_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   i_rst_n && i_clear |-> !i_update)
  else $error("oph_signature: update in the cycle of a clear");
`endif

endmodule
