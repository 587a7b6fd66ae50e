// Loader cover points

module oph_cover_load
  import oph_pkg::*;
(
  input logic                        i_clk,
  input logic                        i_rst_n,
  input logic                        i_start,
  input logic                        i_pipe_idle,
  input logic                        i_busy,
  input logic                        i_done,
  input logic                        i_error,
  input load_error_e                 i_error_code,
  input logic                        i_start_ignored,
  input logic                        i_wait_bank,
  input logic        [NUM_BANKS-1:0] i_bank_busy,
  input bank_t                       i_load_bank,
  input logic                        i_wait_drain,
  input logic        [NUM_BANKS-1:0] i_claim,
  input logic        [NUM_BANKS-1:0] i_released,
  input logic                        i_release_armed,
  input logic                        i_readback,
  input engine_mask_t                i_fenced,
  input engine_mask_t                i_readback_failed
);

  logic error_r;
  logic error_rise;
  logic busy_r;
  engine_mask_t fenced_r;

  // Count each error once, on its first cycle, and a start only when no load was busy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r  <= 1'b0;
      busy_r   <= 1'b0;
      fenced_r <= '0;
    end else begin
      error_r  <= i_error;
      busy_r   <= i_busy;
      fenced_r <= i_fenced;
    end
  end

  assign error_rise = i_error && !error_r;

  // Load results
  c_load_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_done && !i_error);

  c_error_header :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    error_rise && i_error_code == LOAD_ERR_HEADER);

  c_error_geometry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    error_rise && i_error_code == LOAD_ERR_GEOMETRY);

  c_error_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    error_rise && i_error_code == LOAD_ERR_READ);

  c_error_crc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    error_rise && i_error_code == LOAD_ERR_CRC);

  c_error_readback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    error_rise && i_error_code == LOAD_ERR_READBACK);

  c_error_ecc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    error_rise && i_error_code == LOAD_ERR_ECC);

  c_error_misaligned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    error_rise && i_error_code == LOAD_ERR_MISALIGNED);

  // Starts
  c_start_in_flight :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && !busy_r && !i_pipe_idle);

  c_start_ignored :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start_ignored);

  // Background load waiting for the events of its bank to leave
  c_background_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wait_bank && i_bank_busy[i_load_bank]);

  // Loads ready to write but held by the scrubber
  c_direct_release_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wait_drain && i_pipe_idle && !i_released[i_load_bank]);

  c_background_release_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wait_bank && !i_bank_busy[i_load_bank] && !i_released[i_load_bank]);

  // Release still high from the previous claim of the bank
  c_release_stale :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_claim[i_load_bank] && i_released[i_load_bank] && !i_release_armed);

  // Readback results against the engines in service
  c_done_fenced_readback_failed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done && (i_readback_failed & i_fenced) != '0);

  c_error_service_readback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    error_rise && (i_readback_failed & ~i_fenced) != '0);

  c_error_service_readback_fenced :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    error_rise && (i_readback_failed & ~i_fenced) != '0 && i_fenced != '0);

  c_fence_change_readback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_readback && i_fenced != fenced_r);

  // Reset in the middle of a load
  c_reset_in_load :
  cover property (@(posedge i_clk) i_rst_n && i_busy ##1 !i_rst_n);

endmodule

bind oph_load oph_cover_load u_cover (
  .i_clk          (i_clk),
  .i_rst_n        (i_rst_n),
  .i_start        (i_start),
  .i_pipe_idle    (i_pipe_idle),
  .i_busy         (o_busy),
  .i_done         (o_done),
  .i_error        (o_error),
  .i_error_code   (o_error_code),
  .i_start_ignored(o_start_ignored),
  .i_wait_bank    (state_r == STATE_WAIT_BANK),
  .i_bank_busy    (i_bank_busy),
  .i_load_bank    (o_load_bank),
  .i_wait_drain   (state_r == STATE_WAIT_IDLE),
  .i_claim        (o_load_claim),
  .i_released     (i_scrub_released),
  .i_release_armed(release_armed_r),
  .i_readback     (state_r == STATE_READBACK),
  .i_fenced       (i_fenced),
  .i_readback_failed(o_readback_failed)
);
