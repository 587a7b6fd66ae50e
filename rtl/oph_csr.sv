// Control and status registers

module oph_csr
  import oph_pkg::*;
  import oph_csr_pkg::*;
#(
  parameter int NUM_LANES = NUM_LANES_FULL
) (
  input  logic                                    i_clk,
  input  logic                                    i_rst_n,
  input  logic                                    i_csr_awvalid,
  output logic                                    o_csr_awready,
  input  logic             [      CSR_ADDR_W-1:0] i_csr_awaddr,
  input  logic                                    i_csr_wvalid,
  output logic                                    o_csr_wready,
  input  logic             [      CSR_DATA_W-1:0] i_csr_wdata,
  input  logic             [                 3:0] i_csr_wstrb,
  output logic                                    o_csr_bvalid,
  input  logic                                    i_csr_bready,
  output logic             [                 1:0] o_csr_bresp,
  input  logic                                    i_csr_arvalid,
  output logic                                    o_csr_arready,
  input  logic             [      CSR_ADDR_W-1:0] i_csr_araddr,
  output logic                                    o_csr_rvalid,
  input  logic                                    i_csr_rready,
  output logic             [      CSR_DATA_W-1:0] o_csr_rdata,
  output logic             [                 1:0] o_csr_rresp,
  output logic                                    o_hold,
  output logic                                    o_load_start,
  output logic                                    o_load_shadow,
  output logic             [      AXI_ADDR_W-1:0] o_load_addr,
  output logic                                    o_swap_seq_write,
  output seq_t                                    o_swap_seq_data,
  output logic                                    o_swap_arm,
  output logic                                    o_swap_cancel,
  input  logic             [       NUM_BANKS-1:0] i_bank_valid,
  input  bank_t                                   i_active_bank,
  input  logic             [       NUM_BANKS-1:0] i_bank_busy,
  input  bank_t                                   i_load_bank,
  input  logic             [       NUM_BANKS-1:0] i_load_claim,
  input  logic                                    i_swap_armed,
  input  seq_t                                    i_swap_seq,
  input  seq_t                                    i_next_seq,
  input  logic                                    i_swap_may_come,
  input  logic                                    i_swap_done,
  input  seq_t                                    i_swap_done_seq,
  input  logic                                    i_swap_refused,
  input  logic                                    i_load_busy,
  input  logic                                    i_ingest_closed,
  input  logic                                    i_load_done,
  input  logic                                    i_load_error,
  input  load_error_e                             i_load_error_code,
  input  logic             [                31:0] i_load_crc,
  input  logic             [                31:0] i_load_cycles,
  input  logic                                    i_load_start_ignored,
  input  logic                                    i_count_accepted,
  input  logic                                    i_count_overrun,
  input  logic                                    i_count_rejected,
  input  logic                                    i_count_framing,
  input  logic                                    i_count_rec_sent,
  input  logic                                    i_count_rec_dropped,
  input  logic                                    i_count_uncorrectable,
  input  logic                                    i_count_corrected,
  input  logic             [     NUM_ENGINES-1:0] i_ue_valid,
  input  ecc_report_t                             i_ue                 [NUM_ENGINES],
  input  logic             [     NUM_ENGINES-1:0] i_ce_valid,
  input  ecc_report_t                             i_ce                 [NUM_ENGINES],
  input  logic             [     NUM_ENGINES-1:0] i_scrub_report_valid,
  input  scrub_report_t                           i_scrub_report       [NUM_ENGINES],
  input  engine_banks_t                           i_scrub_count_ce,
  input  engine_banks_t                           i_scrub_count_ue,
  input  scrub_positions_t                        i_scrub_position,
  input  scrub_sweeps_t                           i_scrub_sweeps,
  output logic                                    o_scrub_enable,
  output logic             [SCRUB_INTERVAL_W-1:0] o_scrub_interval,
  output logic             [     NUM_ENGINES-1:0] o_inject_start,
  output inject_request_t                         o_inject_request,
  output logic                                    o_inject_cancel,
  input  logic             [     NUM_ENGINES-1:0] i_inject_done,
  input  logic             [     NUM_ENGINES-1:0] i_inject_refused,
  input  logic             [     NUM_ENGINES-1:0] i_inject_aborted,
  output engine_banks_t                           o_engine_bank_ue,
  output logic                                    o_fence_write,
  output engine_mask_t                            o_fence_value,
  output logic                                    o_fence_auto,
  input  engine_mask_t                            i_fenced,
  input  engine_mask_t                            i_engine_busy,
  input  logic                                    i_fence_refused,
  input  logic                                    i_fence_auto_done,
  input  logic                                    i_fence_auto_engine,
  input  engine_banks_t                           i_copy_valid,
  input  engine_mask_t                            i_readback_failed,
  output logic                                    o_hist_write_pending,
  output logic                                    o_hist_write,
  output logic             [ HIST_REG_ADDR_W-1:0] o_hist_write_address,
  output csr_data_t                               o_hist_write_data,
  output csr_strb_t                               o_hist_write_strobe,
  input  logic                                    i_hist_write_hold,
  output logic                                    o_hist_read,
  output logic             [ HIST_REG_ADDR_W-1:0] o_hist_read_address,
  input  logic                                    i_hist_read_valid,
  input  csr_data_t                               i_hist_read_data,
  output logic                                    o_irq,

  // Decision registers of both banks
  output logic        [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] o_class_en,
  output score_t      [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] o_thresh,
  output code_t       [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] o_code,
  output limit_maps_t                                                   o_limit_map,

  // Trigger limits and the second channel
  output bucket_mask_t                            o_limit_enable,
  output limit_period_t  [       NUM_BUCKETS-1:0] o_limit_period,
  output bucket_mask_t                            o_limit_period_write,
  output limit_burst_t   [       NUM_BUCKETS-1:0] o_limit_burst,
  input  limit_burst_t   [       NUM_BUCKETS-1:0] i_limit_level,
  input  bucket_mask_t                            i_count_limited,
  output logic           [CH2_SETTING_COPIES-1:0] o_ch2_enable,
  output logic           [            BEAT_W-1:0] o_ch2_beat,
  output ch2_tolerance_t                          o_ch2_tol_x,
  output ch2_tolerance_t                          o_ch2_tol_y,
  output ch2_age_t       [CH2_SETTING_COPIES-1:0] o_ch2_age,
  input  ch2_count_t                              i_ch2_entries,
  input  logic                                    i_count_ch2_matched,
  input  logic                                    i_count_ch2_missed,
  input  ch2_count_t                              i_count_ch2_expired,
  input  logic                                    i_count_ch2_discarded,
  input  logic                                    i_count_ch2_dropped,
  input  logic                                    i_count_ch2_framing
);

  // Committed write, seen by every register group
  logic write;
  csr_addr_t write_address;
  csr_data_t write_data;
  engine_banks_t engine_bank_ue;
  group_strobes_t write_strobe;
  thresh_strobes_t thresh_strobe;
  thresh_data_t thresh_data;
  csr_data_t limit_map_data;
  csr_strb_t limit_map_strobe;
  csr_data_t limit_ch2_data;
  csr_strb_t merge_strobe;
  logic write_decision;
  bank_t write_bank;
  logic decision_held;
  logic hist_write_pending;
  logic write_held;

  // Read address, and each group's value of it
  logic read;
  group_slices_t group_read;
  group_addresses_t read_address;
  csr_data_t read_control;
  csr_data_t read_decision;
  csr_data_t read_counters;
  csr_data_t read_logs;
  csr_data_t read_scrub;
  csr_data_t read_limit;
  csr_data_t read_ch2;
  csr_data_t read_data;

  // Causes and counts
  logic swap_refused;
  count_step_t [NUM_COUNTERS-1:0] count_steps;

  // Bus slave
  oph_csr_bus u_bus (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_csr_awvalid       (i_csr_awvalid),
    .o_csr_awready       (o_csr_awready),
    .i_csr_awaddr        (i_csr_awaddr),
    .i_csr_wvalid        (i_csr_wvalid),
    .o_csr_wready        (o_csr_wready),
    .i_csr_wdata         (i_csr_wdata),
    .i_csr_wstrb         (i_csr_wstrb),
    .o_csr_bvalid        (o_csr_bvalid),
    .i_csr_bready        (i_csr_bready),
    .o_csr_bresp         (o_csr_bresp),
    .i_csr_arvalid       (i_csr_arvalid),
    .o_csr_arready       (o_csr_arready),
    .i_csr_araddr        (i_csr_araddr),
    .o_csr_rvalid        (o_csr_rvalid),
    .i_csr_rready        (i_csr_rready),
    .o_csr_rdata         (o_csr_rdata),
    .o_csr_rresp         (o_csr_rresp),
    .o_write             (write),
    .o_write_address     (write_address),
    .o_write_data        (write_data),
    .o_group_strobe      (write_strobe),
    .o_thresh_strobe     (thresh_strobe),
    .o_thresh_data       (thresh_data),
    .o_limit_map_data    (limit_map_data),
    .o_limit_map_strobe  (limit_map_strobe),
    .o_limit_ch2_data    (limit_ch2_data),
    .o_merge_strobe      (merge_strobe),
    .o_write_decision    (write_decision),
    .o_write_bank        (write_bank),
    .i_write_held        (write_held),
    .o_read              (read),
    .o_group_read        (group_read),
    .o_group_read_address(read_address),
    .i_read_data         (read_data),
    .o_hist_write_pending(hist_write_pending),
    .o_hist_write        (o_hist_write),
    .o_hist_write_address(o_hist_write_address),
    .o_hist_write_data   (o_hist_write_data),
    .o_hist_write_strobe (o_hist_write_strobe),
    .o_hist_read         (o_hist_read),
    .o_hist_read_address (o_hist_read_address),
    .i_hist_read_valid   (i_hist_read_valid),
    .i_hist_read_data    (i_hist_read_data)
  );

  // Hold a write for the decision registers of a bank in flight, or while the
  // histogram unit holds a write to its settings
  assign write_held = decision_held || (hist_write_pending && i_hist_write_hold);
  assign o_hist_write_pending = hist_write_pending;

  // Each group reads 0 outside its own registers
  assign read_data = read_control | read_decision | read_counters | read_logs | read_scrub |
      read_limit | read_ch2;

  // Control, load and swap
  oph_csr_control #(
    .NUM_LANES(NUM_LANES)
  ) u_control (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_write             (write),
    .i_write_address     (write_address),
    .i_write_data        (write_data),
    .i_write_strobe      (write_strobe[GROUP_CONTROL]),
    .i_merge_strobe      (merge_strobe),
    .i_read              (group_read[GROUP_CONTROL]),
    .i_read_address      (read_address[GROUP_CONTROL]),
    .o_read_data         (read_control),
    .o_hold              (o_hold),
    .o_load_start        (o_load_start),
    .o_load_shadow       (o_load_shadow),
    .o_load_addr         (o_load_addr),
    .o_swap_seq_write    (o_swap_seq_write),
    .o_swap_seq_data     (o_swap_seq_data),
    .o_swap_arm          (o_swap_arm),
    .o_swap_cancel       (o_swap_cancel),
    .o_swap_refused      (swap_refused),
    .i_bank_valid        (i_bank_valid),
    .i_active_bank       (i_active_bank),
    .i_load_bank         (i_load_bank),
    .i_swap_armed        (i_swap_armed),
    .i_swap_seq          (i_swap_seq),
    .i_next_seq          (i_next_seq),
    .i_swap_done         (i_swap_done),
    .i_swap_done_seq     (i_swap_done_seq),
    .i_swap_refused      (i_swap_refused),
    .i_load_busy         (i_load_busy),
    .i_ingest_closed     (i_ingest_closed),
    .i_load_done         (i_load_done),
    .i_load_error        (i_load_error),
    .i_load_error_code   (i_load_error_code),
    .i_load_crc          (i_load_crc),
    .i_load_cycles       (i_load_cycles),
    .i_load_start_ignored(i_load_start_ignored),
    .i_readback_failed   (i_readback_failed),
    .o_fence_write       (o_fence_write),
    .o_fence_value       (o_fence_value),
    .o_fence_auto        (o_fence_auto),
    .i_fenced            (i_fenced),
    .i_engine_busy       (i_engine_busy),
    .i_fence_refused     (i_fence_refused),
    .i_fence_auto_done   (i_fence_auto_done),
    .i_fence_auto_engine (i_fence_auto_engine),
    .i_copy_valid        (i_copy_valid),
    .i_engine_bank_ue    (engine_bank_ue)
  );

  // Decision registers and their write hold
  oph_csr_decision u_decision (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_write           (write),
    .i_write_address   (write_address),
    .i_write_data      (write_data),
    .i_write_strobe    (write_strobe[GROUP_DECISION]),
    .i_thresh_strobe   (thresh_strobe),
    .i_thresh_data     (thresh_data),
    .i_limit_map_data  (limit_map_data),
    .i_limit_map_strobe(limit_map_strobe),
    .i_write_decision  (write_decision),
    .i_write_bank      (write_bank),
    .o_write_held      (decision_held),
    .i_read            (group_read[GROUP_DECISION]),
    .i_read_address    (read_address[GROUP_DECISION]),
    .o_read_data       (read_decision),
    .i_bank_busy       (i_bank_busy),
    .i_active_bank     (i_active_bank),
    .i_swap_may_come   (i_swap_may_come),
    .o_class_en        (o_class_en),
    .o_thresh          (o_thresh),
    .o_code            (o_code),
    .o_limit_map       (o_limit_map)
  );

  // Trigger limit registers, written from the data copy they share with the second channel
  oph_csr_limit u_limit (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_write        (write),
    .i_write_address(write_address),
    .i_write_data   (limit_ch2_data),
    .i_write_strobe (write_strobe[GROUP_LIMIT]),
    .i_read         (group_read[GROUP_LIMIT]),
    .i_read_address (read_address[GROUP_LIMIT]),
    .o_read_data    (read_limit),
    .o_enable       (o_limit_enable),
    .o_period       (o_limit_period),
    .o_period_write (o_limit_period_write),
    .o_burst        (o_limit_burst),
    .i_level        (i_limit_level)
  );

  // Second channel registers
  oph_csr_ch2 u_ch2 (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_write        (write),
    .i_write_address(write_address),
    .i_write_data   (limit_ch2_data),
    .i_write_strobe (write_strobe[GROUP_CH2]),
    .i_read         (group_read[GROUP_CH2]),
    .i_read_address (read_address[GROUP_CH2]),
    .o_read_data    (read_ch2),
    .o_enable       (o_ch2_enable),
    .o_beat         (o_ch2_beat),
    .o_tol_x        (o_ch2_tol_x),
    .o_tol_y        (o_ch2_tol_y),
    .o_age          (o_ch2_age),
    .i_entries      (i_ch2_entries)
  );

  // Count steps in the order of the counter table
  always_comb begin
    count_steps = '0;
    count_steps[COUNT_ACCEPTED] = count_step_t'(i_count_accepted);
    count_steps[COUNT_OVERRUN] = count_step_t'(i_count_overrun);
    count_steps[COUNT_REJECTED] = count_step_t'(i_count_rejected);
    count_steps[COUNT_FRAMING] = count_step_t'(i_count_framing);
    count_steps[COUNT_REC_SENT] = count_step_t'(i_count_rec_sent);
    count_steps[COUNT_REC_DROPPED] = count_step_t'(i_count_rec_dropped);
    count_steps[COUNT_UNCORRECTABLE] = count_step_t'(i_count_uncorrectable);
    count_steps[COUNT_CORRECTED] = count_step_t'(i_count_corrected);
    count_steps[COUNT_SCRUB_CE] = count_step_t'(count_ones(i_scrub_count_ce));
    count_steps[COUNT_SCRUB_UE] = count_step_t'(count_ones(i_scrub_count_ue));
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      count_steps[COUNT_LIMIT+b] = count_step_t'(i_count_limited[b]);
    end
    count_steps[COUNT_CH2_MATCHED] = count_step_t'(i_count_ch2_matched);
    count_steps[COUNT_CH2_MISSED] = count_step_t'(i_count_ch2_missed);
    count_steps[COUNT_CH2_EXPIRED] = count_step_t'(i_count_ch2_expired);
    count_steps[COUNT_CH2_DISCARDED] = count_step_t'(i_count_ch2_discarded);
    count_steps[COUNT_CH2_DROPPED] = count_step_t'(i_count_ch2_dropped);
    count_steps[COUNT_CH2_FRAMING] = count_step_t'(i_count_ch2_framing);
  end

  oph_csr_counters u_counters (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_write        (write),
    .i_write_address(write_address),
    .i_write_data   (write_data),
    .i_write_strobe (write_strobe[GROUP_COUNTERS]),
    .i_read         (group_read[GROUP_COUNTERS]),
    .i_read_address (read_address[GROUP_COUNTERS]),
    .o_read_data    (read_counters),
    .i_steps        (count_steps)
  );

  // Logs, bank error flags and interrupt
  oph_csr_logs u_logs (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_write             (write),
    .i_write_address     (write_address),
    .i_write_data        (write_data),
    .i_write_strobe      (write_strobe[GROUP_LOGS]),
    .i_read              (group_read[GROUP_LOGS]),
    .i_read_address      (read_address[GROUP_LOGS]),
    .o_read_data         (read_logs),
    .i_ue_valid          (i_ue_valid),
    .i_ue                (i_ue),
    .i_ce_valid          (i_ce_valid),
    .i_ce                (i_ce),
    .i_scrub_report_valid(i_scrub_report_valid),
    .i_scrub_report      (i_scrub_report),
    .i_scrub_count_ue    (i_scrub_count_ue),
    .i_load_claim        (i_load_claim),
    .i_load_done         (i_load_done),
    .i_load_error        (i_load_error),
    .i_rec_dropped       (i_count_rec_dropped),
    .i_overrun           (i_count_overrun),
    .i_framing           (i_count_framing),
    .i_rejected          (i_count_rejected),
    .i_swap_done         (i_swap_done),
    .i_swap_refused      (swap_refused),
    .i_fenced            (i_fenced),
    .i_fence_refused     (i_fence_refused),
    .i_fence_auto_done   (i_fence_auto_done),
    .i_limited           (i_count_limited),
    .i_ch2_dropped       (i_count_ch2_dropped),
    .i_ch2_framing       (i_count_ch2_framing),
    .o_engine_bank_ue    (engine_bank_ue),
    .o_irq               (o_irq)
  );

  assign o_engine_bank_ue = engine_bank_ue;

  // Scrub control and injection
  oph_csr_scrub #(
    .NUM_LANES(NUM_LANES)
  ) u_scrub (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_write         (write),
    .i_write_address (write_address),
    .i_write_data    (write_data),
    .i_write_strobe  (write_strobe[GROUP_SCRUB]),
    .i_read          (group_read[GROUP_SCRUB]),
    .i_read_address  (read_address[GROUP_SCRUB]),
    .o_read_data     (read_scrub),
    .i_scrub_position(i_scrub_position),
    .i_scrub_sweeps  (i_scrub_sweeps),
    .o_scrub_enable  (o_scrub_enable),
    .o_scrub_interval(o_scrub_interval),
    .o_inject_start  (o_inject_start),
    .o_inject_request(o_inject_request),
    .o_inject_cancel (o_inject_cancel),
    .i_inject_done   (i_inject_done),
    .i_inject_refused(i_inject_refused),
    .i_inject_aborted(i_inject_aborted)
  );

  // Assertions
`ifndef SYNTHESIS
  logic bvalid_r;
  logic [7:0] commands;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r <= 1'b0;
    end else begin
      bvalid_r <= o_csr_bvalid;
    end
  end

  assign commands = {
    o_load_start,
    o_swap_seq_write,
    o_swap_arm,
    o_swap_cancel,
    |o_inject_start,
    o_inject_cancel,
    o_fence_write,
    |o_limit_period_write
  };

  // Requests to the loader, the ingest and the engines go with their write response
  command_pulse_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      commands != '0 |-> o_csr_bvalid && !bvalid_r && $onehot(
    commands
  ))
  else $error("oph_csr: request %b outside its write response", commands);

  // Only mapped registers read other than 0
  read_groups_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n)) $onehot0(
    {read_control != '0, read_decision != '0, read_counters != '0, read_logs != '0,
                read_scrub != '0, read_limit != '0, read_ch2 != '0}
  ) || !$past(
    read && i_rst_n
  ))
  else $error("oph_csr: two register groups answered one read");

  // A histogram write leaves only when the unit does not hold it
  hist_write_hold_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      o_hist_write |-> o_hist_write_pending && !i_hist_write_hold)
  else $error("oph_csr: histogram write completed under the unit's hold");

  // The scrub counters take one count per engine and bank that reports
  scrub_steps_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      count_steps[COUNT_SCRUB_CE] == count_step_t'($countones(
    i_scrub_count_ce
  )) && count_steps[COUNT_SCRUB_UE] == count_step_t'($countones(
    i_scrub_count_ue
  )))
  else $error("oph_csr: scrub step differs from its pulses");

  // Settings of the limiter and the second channel change only after a commit
  settings_kept_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   i_rst_n && !write |=> $stable(
    {
      o_limit_map,
      o_limit_enable,
      o_limit_period,
      o_limit_burst,
      o_ch2_enable,
      o_ch2_beat,
      o_ch2_tol_x,
      o_ch2_tol_y,
      o_ch2_age
    }
  ))
  else $error("oph_csr: limit or second channel setting changed without a write");

  reset_quiet_a :
  assert property (@(posedge i_clk) !i_rst_n |=> commands == '0 && !o_irq && !o_hist_write &&
      !o_hist_read)
  else $error("oph_csr: request or interrupt after reset");
`endif

endmodule
