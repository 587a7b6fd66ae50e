// Decision register cover points

module oph_cover_csr_decision
  import oph_pkg::*;
  import oph_csr_pkg::*;
(
  input logic                      i_clk,
  input logic                      i_rst_n,
  input logic                      i_write_decision,
  input logic                      i_write_held,
  input csr_addr_t                 i_write_address,
  input bank_t                     i_write_bank,
  input bank_t                     i_active_bank,
  input logic      [NUM_BANKS-1:0] i_bank_busy
);

  localparam csr_addr_t BANK_MASK = ~BANK_OFFSET;

  logic map_address;
  logic map_held_inactive;

  // Match the write address with a LIMIT_MAP word of either bank
  always_comb begin
    map_address = 1'b0;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      map_address |= (i_write_address & BANK_MASK) == OFFSET_LIMIT_MAP + csr_addr_t'(4 * r);
    end
  end

  // Find a LIMIT_MAP write of the inactive bank held by its events in flight
  assign map_held_inactive = i_write_decision && i_write_held && map_address
      && (i_write_bank != i_active_bank) && i_bank_busy[i_write_bank];

  c_limit_map_held_inactive :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) map_held_inactive);

endmodule

bind oph_csr_decision oph_cover_csr_decision u_cover (
  .i_clk           (i_clk),
  .i_rst_n         (i_rst_n),
  .i_write_decision(i_write_decision),
  .i_write_held    (write_held),
  .i_write_address (i_write_address),
  .i_write_bank    (i_write_bank),
  .i_active_bank   (i_active_bank),
  .i_bank_busy     (i_bank_busy)
);
