// ASAP7 fakeregfile_32x46 simulation model

module fakeregfile_32x46 (
  input  logic        rclk,
  input  logic        wclk,
  input  logic        ren_in,
  input  logic        wen_in,
  input  logic [ 4:0] raddr_in,
  input  logic [ 4:0] waddr_in,
  input  logic [45:0] wdata_in,
  input  logic [45:0] wmask_in,
  output logic [45:0] rdata_out
);

  logic [45:0] memory[32];

  // Write masked bits
  // An unknown enable spoils the addressed word.
  always @(posedge wclk) begin
    if ($isunknown(wen_in)) begin
      memory[waddr_in] <= 'x;
    end else if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read, old word on a same-address write
  // The output is unknown after a cycle without a read, as in the platform's own model, so a
  // design that relies on it holding fails in simulation.
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= memory[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
