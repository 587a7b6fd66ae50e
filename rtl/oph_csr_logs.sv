// Error logs, bank error flags and interrupt

module oph_csr_logs
  import oph_pkg::*;
  import oph_csr_pkg::*;
(
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  logic                            i_write,
  input  csr_addr_t                       i_write_address,
  input  csr_data_t                       i_write_data,
  input  csr_strb_t                       i_write_strobe,
  input  csr_slices_t                     i_read,
  input  csr_addr_t                       i_read_address,
  output csr_data_t                       o_read_data,
  input  logic          [NUM_ENGINES-1:0] i_ue_valid,
  input  ecc_report_t                     i_ue                [NUM_ENGINES],
  input  logic          [NUM_ENGINES-1:0] i_ce_valid,
  input  ecc_report_t                     i_ce                [NUM_ENGINES],
  input  logic          [NUM_ENGINES-1:0] i_scrub_report_valid,
  input  scrub_report_t                   i_scrub_report      [NUM_ENGINES],
  input  engine_banks_t                   i_scrub_count_ue,
  input  logic          [  NUM_BANKS-1:0] i_load_claim,
  input  logic                            i_load_done,
  input  logic                            i_load_error,
  input  logic                            i_rec_dropped,
  input  logic                            i_overrun,
  input  logic                            i_framing,
  input  logic                            i_rejected,
  input  logic                            i_swap_done,
  input  logic                            i_swap_refused,
  input  engine_mask_t                    i_fenced,
  input  logic                            i_fence_refused,
  input  logic                            i_fence_auto_done,
  input  bucket_mask_t                    i_limited,
  input  logic                            i_ch2_dropped,
  input  logic                            i_ch2_framing,
  output engine_banks_t                   o_engine_bank_ue,
  output logic                            o_irq
);

  localparam int ECC_REPORT_W = $bits(ecc_report_t);
  localparam int SCRUB_REPORT_W = $bits(scrub_report_t);

  // Write selects
  csr_data_t write_bits;
  logic select_irq_status;
  logic select_irq_enable;
  logic ue_clear;
  logic ce_clear;
  logic scrub_clear;

  // Logs
  logic [NUM_ENGINES-1:0][ECC_REPORT_W-1:0] ue_reports;
  logic [NUM_ENGINES-1:0][ECC_REPORT_W-1:0] ce_reports;
  logic [NUM_ENGINES-1:0][SCRUB_REPORT_W-1:0] scrub_reports;
  logic [NUM_ENGINES-1:0] scrub_valid;
  logic ue_valid_r;
  logic ue_overflow_r;
  ecc_report_t ue_report_r;
  logic ce_valid_r;
  logic ce_overflow_r;
  ecc_report_t ce_report_r;
  logic scrub_valid_r;
  logic scrub_overflow_r;
  scrub_report_t scrub_report_r;

  // Bank error flags, per engine, and their OR over both engines and over those in service
  engine_banks_t bank_ue_r;
  engine_banks_t walk_ue_bank;
  logic [NUM_BANKS-1:0] scrub_ue_bank;
  logic [NUM_BANKS-1:0] bank_ue_any;
  logic [NUM_BANKS-1:0] bank_ue_service;
  logic scrub_first_ue;

  // Interrupt
  logic [NUM_IRQ-1:0] irq_status_r;
  logic [NUM_IRQ-1:0] irq_enable_r;
  logic [NUM_IRQ-1:0] irq_set;
  logic [NUM_IRQ-1:0] irq_clear;
  logic irq_pending;
  logic irq_r;

  // Read
  csr_data_t read_value;
  csr_data_t read_data_r;

  // Decode the write address
  assign write_bits = i_write_data & strobe_mask(i_write_strobe);
  assign select_irq_status = i_write && (i_write_address == OFFSET_IRQ_STATUS);
  assign select_irq_enable = i_write && (i_write_address == OFFSET_IRQ_ENABLE);
  assign ue_clear = i_write && (i_write_address == OFFSET_UE_STATUS) &&
      write_bits[LOG_STATUS_VALID];
  assign ce_clear = i_write && (i_write_address == OFFSET_CE_STATUS) &&
      write_bits[LOG_STATUS_VALID];
  assign scrub_clear = i_write && (i_write_address == OFFSET_SCRUB_LOG_STATUS) &&
      write_bits[LOG_STATUS_VALID];

  // Mark the banks in which an engine found an uncorrectable error
  // The flags are cleared while a load of the bank has claimed it, and the load
  // replaces every word, so a report during the claim leaves them clear.
  always_comb begin
    walk_ue_bank  = '0;
    scrub_ue_bank = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (i_ue_valid[engine]) begin
        walk_ue_bank[engine][i_ue[engine].bank] = 1'b1;
      end
      scrub_ue_bank |= i_scrub_count_ue[engine];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_ue_r <= '0;
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        bank_ue_r[engine] <= ~i_load_claim &
            (bank_ue_r[engine] | walk_ue_bank[engine] | i_scrub_count_ue[engine]);
      end
    end
  end

  // Combine the engines' flags
  always_comb begin
    bank_ue_any = '0;
    bank_ue_service = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      bank_ue_any |= bank_ue_r[engine];
      if (!i_fenced[engine]) begin
        bank_ue_service |= bank_ue_r[engine];
      end
    end
  end

  // Keep scrub reports, apart from a UE of a bank that either engine has marked
  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      scrub_valid[engine] = i_scrub_report_valid[engine] &&
          !(i_scrub_report[engine].uncorrectable && bank_ue_any[i_scrub_report[engine].bank]);
      ue_reports[engine] = i_ue[engine];
      ce_reports[engine] = i_ce[engine];
      scrub_reports[engine] = i_scrub_report[engine];
    end
  end

  assign scrub_first_ue = |(scrub_ue_bank & ~bank_ue_any);

  // Logs, engine 0 first
  oph_csr_log #(
    .WIDTH  (ECC_REPORT_W),
    .SOURCES(NUM_ENGINES)
  ) u_ue_log (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_valid   (i_ue_valid),
    .i_report  (ue_reports),
    .i_clear   (ue_clear),
    .o_valid   (ue_valid_r),
    .o_overflow(ue_overflow_r),
    .o_report  (ue_report_r)
  );

  oph_csr_log #(
    .WIDTH  (ECC_REPORT_W),
    .SOURCES(NUM_ENGINES)
  ) u_ce_log (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_valid   (i_ce_valid),
    .i_report  (ce_reports),
    .i_clear   (ce_clear),
    .o_valid   (ce_valid_r),
    .o_overflow(ce_overflow_r),
    .o_report  (ce_report_r)
  );

  oph_csr_log #(
    .WIDTH  (SCRUB_REPORT_W),
    .SOURCES(NUM_ENGINES)
  ) u_scrub_log (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_valid   (scrub_valid),
    .i_report  (scrub_reports),
    .i_clear   (scrub_clear),
    .o_valid   (scrub_valid_r),
    .o_overflow(scrub_overflow_r),
    .o_report  (scrub_report_r)
  );

  // Interrupt status, a set wins over a clear
  assign irq_set[IRQ_LOAD_DONE] = i_load_done;
  assign irq_set[IRQ_LOAD_ERR] = i_load_error;
  assign irq_set[IRQ_ECC_UE] = |i_ue_valid || scrub_first_ue;
  assign irq_set[IRQ_REC_DROP] = i_rec_dropped;
  assign irq_set[IRQ_OVERRUN] = i_overrun;
  assign irq_set[IRQ_FRAMING] = i_framing;
  assign irq_set[IRQ_REJECT] = i_rejected;
  assign irq_set[IRQ_SWAP_DONE] = i_swap_done;
  assign irq_set[IRQ_SWAP_ERR] = i_swap_refused;
  assign irq_set[IRQ_ECC_CE] = |i_ce_valid;
  assign irq_set[IRQ_FENCE] = i_fence_auto_done;
  assign irq_set[IRQ_FENCE_ERR] = i_fence_refused;
  assign irq_set[IRQ_LIMIT] = |i_limited;
  assign irq_set[IRQ_CH2] = i_ch2_dropped || i_ch2_framing;
  assign irq_pending = |(irq_status_r & irq_enable_r);
  assign irq_clear = select_irq_status ? write_bits[IRQ_CAUSES+:IRQ_CAUSES_W] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r <= 1'b0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
      for (int i = 0; i < IRQ_CAUSES_W; i++) begin
        if (select_irq_enable && i_write_strobe[field_byte(IRQ_CAUSES+i)]) begin
          irq_enable_r[i] <= i_write_data[IRQ_CAUSES+i];
        end
      end
      irq_r <= irq_pending;
    end
  end

  // Select the read value
  // The STATUS fields beside VALID read 0 once a clear has emptied the log.
  always_comb begin
    read_value = '0;
    case (i_read_address)
      OFFSET_IRQ_STATUS: read_value[IRQ_CAUSES+:IRQ_CAUSES_W] = irq_status_r;
      OFFSET_IRQ_ENABLE: read_value[IRQ_CAUSES+:IRQ_CAUSES_W] = irq_enable_r;
      OFFSET_UE_STATUS: begin
        read_value[LOG_STATUS_VALID] = ue_valid_r;
        read_value[LOG_STATUS_OVERFLOW] = ue_overflow_r;
        read_value[LOG_STATUS_SYNDROME+:LOG_STATUS_SYNDROME_W] =
            ue_valid_r ? ue_report_r.syndrome : '0;
      end
      OFFSET_UE_WHERE:
      read_value = where_word(
        ue_report_r.engine,
        ue_report_r.bank,
        ue_report_r.lane,
        ue_report_r.memory,
        ue_report_r.address
      );
      OFFSET_UE_SEQ: read_value = ue_report_r.seq;
      OFFSET_CE_STATUS: begin
        read_value[LOG_STATUS_VALID] = ce_valid_r;
        read_value[LOG_STATUS_OVERFLOW] = ce_overflow_r;
        read_value[LOG_STATUS_SYNDROME+:LOG_STATUS_SYNDROME_W] =
            ce_valid_r ? ce_report_r.syndrome : '0;
      end
      OFFSET_CE_WHERE:
      read_value = where_word(
        ce_report_r.engine,
        ce_report_r.bank,
        ce_report_r.lane,
        ce_report_r.memory,
        ce_report_r.address
      );
      OFFSET_CE_SEQ: read_value = ce_report_r.seq;
      OFFSET_SCRUB_STATUS:
      read_value[SCRUB_STATUS_BANK_UE+:SCRUB_STATUS_BANK_UE_W] = bank_ue_service;
      OFFSET_SCRUB_LOG_STATUS: begin
        read_value[LOG_STATUS_VALID] = scrub_valid_r;
        read_value[LOG_STATUS_OVERFLOW] = scrub_overflow_r;
        read_value[LOG_STATUS_UE] = scrub_valid_r && scrub_report_r.uncorrectable;
        read_value[LOG_STATUS_SYNDROME+:LOG_STATUS_SYNDROME_W] =
            scrub_valid_r ? scrub_report_r.syndrome : '0;
      end
      OFFSET_SCRUB_LOG_WHERE:
      read_value = where_word(
        scrub_report_r.engine,
        scrub_report_r.bank,
        scrub_report_r.lane,
        scrub_report_r.memory,
        scrub_report_r.address
      );
      default: read_value = '0;
    endcase
  end

  // Register the read value, a slice per read enable copy
  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_read_slice
    always_ff @(posedge i_clk) begin
      if (i_read[s]) begin
        read_data_r[s*SLICE_W+:SLICE_W] <= read_value[s*SLICE_W+:SLICE_W];
      end
    end
  end

  // Outputs
  assign o_read_data = read_data_r;
  assign o_engine_bank_ue = bank_ue_r;
  assign o_irq = irq_r;

  // Assertions
`ifndef SYNTHESIS
  // The new causes follow their pulses
  cause_set_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && (i_limited != '0 || i_ch2_dropped || i_ch2_framing) |=>
      (!$past(
      i_limited != '0
  ) || irq_status_r[IRQ_LIMIT]) && (!$past(
      i_ch2_dropped || i_ch2_framing
  ) || irq_status_r[IRQ_CH2]))
  else $error("oph_csr_logs: LIMIT or CH2 cause lost");

  irq_follows_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   i_rst_n |=> o_irq == $past(irq_pending))
  else $error("oph_csr_logs: interrupt does not follow its causes");

  // Reports name the engine they come from
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : gen_engine_check
    report_engine_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        (!i_ue_valid[e] || i_ue[e].engine == 1'(e)) &&
        (!i_ce_valid[e] || i_ce[e].engine == 1'(e)) &&
        (!i_scrub_report_valid[e] || i_scrub_report[e].engine == 1'(e)))
    else $error("oph_csr_logs: report of engine %0d names another engine", e);

    // A scrub UE report goes with the count of its bank, which marks the bank
    scrub_ue_counted_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        i_scrub_report_valid[e] && i_scrub_report[e].uncorrectable |->
        i_scrub_count_ue[e][i_scrub_report[e].bank])
    else $error("oph_csr_logs: scrub UE report of engine %0d without its count", e);
  end

  // A claimed bank is clear in both engines, and an unclaimed bank's flag only rises
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : gen_claim_check
    bank_ue_claim_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        i_rst_n |=> (o_engine_bank_ue[e] & $past(
        i_load_claim
    )) == '0 && (($past(
        o_engine_bank_ue[e]
    ) & ~$past(
        i_load_claim
    ) & ~o_engine_bank_ue[e]) == '0))
    else $error("oph_csr_logs: BANK_UE of engine %0d cleared without a claim or kept under one", e);
  end

  // With no engine fenced, SCRUB_STATUS reads the flags of both engines
  bank_ue_service_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_fenced == '0 |-> bank_ue_service == bank_ue_any)
  else $error("oph_csr_logs: SCRUB_STATUS differs from the flags with both engines in service");

  irq_reset_a :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_irq)
  else $error("oph_csr_logs: interrupt raised after reset");
`endif

endmodule
