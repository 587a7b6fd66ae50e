// Ingest traffic and engine fencing cover points

module oph_cover_ingest
  import oph_pkg::*;
(
  input logic                          i_clk,
  input logic                          i_rst_n,
  input logic                          i_feat_tvalid,
  input logic                          i_load_request,
  input logic                          i_closed,
  input logic          [NUM_BANKS-1:0] i_bank_valid,
  input engine_banks_t                 i_copy_valid,
  input engine_banks_t                 i_engine_bank_ue,
  input engine_mask_t                  i_fenced,
  input logic                          i_fence_write,
  input engine_mask_t                  i_fence_value,
  input engine_mask_t                  i_auto_request,
  input engine_mask_t                  i_auto_granted,
  input engine_mask_t                  i_auto_state,
  input logic                          i_software_refused,
  input logic                          i_first_beat,
  input logic                          i_overrun,
  input logic                          i_first_spaced,
  input logic                          i_rejected,
  input logic                          i_closed_event,
  input logic                          i_engine,
  input bank_t                         i_event_bank
);

  localparam int FULL_RATE_BEATS = 2 * BEATS_PER_EVENT;

  engine_mask_t returning;
  logic software_change;
  logic software_granted;
  logic [NUM_BANKS-1:0] copy_missing;
  logic [NUM_BANKS-1:0] copy_marked;

  // Split a refused unfence by what keeps the engine out
  assign software_change = i_fence_write && (i_fence_value != i_auto_state);
  assign software_granted = software_change && !i_software_refused;
  assign returning = i_auto_state & ~i_fence_value;

  always_comb begin
    copy_missing = '0;
    copy_marked  = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (returning[engine]) begin
        copy_missing |= i_bank_valid & ~i_copy_valid[engine];
        copy_marked  |= i_bank_valid & i_copy_valid[engine] & i_engine_bank_ue[engine];
      end
    end
  end

  // Two events back to back at full rate, then reset
  c_reset_full_rate :
  cover property (@(posedge i_clk) (i_rst_n && i_feat_tvalid) [* FULL_RATE_BEATS] ##1 !i_rst_n);

  // Beats arriving as a load closes the ingest
  c_load_request_traffic :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load_request && !i_closed && i_feat_tvalid);

  // Software fence and unfence
  c_software_fence :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    software_granted && i_fence_value != '0);

  c_software_unfence :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    software_granted && i_fence_value == '0);

  // Automatic fence of each engine
  c_auto_fence_engine0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_auto_granted[0]);

  c_auto_fence_engine1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_auto_granted[1]);

  // Refused software requests, one label per reason
  c_refused_both_engines :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) software_change && i_fence_value == '1);

  c_refused_both_bits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    software_change && i_fence_value != '1 && (i_fence_value ^ i_auto_state) == '1);

  c_refused_unfence_copy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    software_change && i_fence_value == '0 && copy_missing != '0);

  c_refused_unfence_bank_ue :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    software_change && i_fence_value == '0 && copy_missing == '0 && copy_marked != '0);

  // Refused automatic requests: the partner already fenced, and both engines in one cycle
  c_refused_auto_partner :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_auto_request[0] && i_fenced == 2'b10) || (i_auto_request[1] && i_fenced == 2'b01));

  c_refused_auto_both :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_auto_request == '1 && i_fenced == '0);

  // Overrun by the half-rate gap alone
  c_half_rate_overrun :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_first_beat && i_overrun && i_first_spaced);

  // Rejected because the event's engine has no valid copy of a valid bank
  c_rejected_copy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rejected && !i_closed_event && i_bank_valid[i_event_bank] &&
    !i_copy_valid[i_engine][i_event_bank]);

endmodule

bind oph_ingest oph_cover_ingest u_cover (
  .i_clk             (i_clk),
  .i_rst_n           (i_rst_n),
  .i_feat_tvalid     (i_feat_tvalid),
  .i_load_request    (i_load_request),
  .i_closed          (o_closed),
  .i_bank_valid      (i_bank_valid),
  .i_copy_valid      (i_copy_valid),
  .i_engine_bank_ue  (i_engine_bank_ue),
  .i_fenced          (fenced_r),
  .i_fence_write     (fence_write_r),
  .i_fence_value     (fence_value_r),
  .i_auto_request    (auto_request),
  .i_auto_granted    (auto_granted),
  .i_auto_state      (auto_state),
  .i_software_refused(software_refused),
  .i_first_beat      (first_beat),
  .i_overrun         (overrun),
  .i_first_spaced    (since_first_r == SINCE_FULL),
  .i_rejected        (rejected),
  .i_closed_event    (reject_nxt),
  .i_engine          (engine_now),
  .i_event_bank      (event_bank)
);
