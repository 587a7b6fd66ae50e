// Register block proof wrapper

module oph_formal_csr
  import oph_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  logic                             i_csr_awvalid,
  input  logic           [ CSR_ADDR_W-1:0] i_csr_awaddr,
  input  logic                             i_csr_wvalid,
  input  logic           [ CSR_DATA_W-1:0] i_csr_wdata,
  input  logic           [            3:0] i_csr_wstrb,
  input  logic                             i_csr_bready,
  input  logic                             i_csr_arvalid,
  input  logic           [ CSR_ADDR_W-1:0] i_csr_araddr,
  input  logic                             i_csr_rready,
  input  logic           [  NUM_BANKS-1:0] i_bank_valid,
  input  bank_t                            i_active_bank,
  input  logic           [  NUM_BANKS-1:0] i_bank_busy,
  input  bank_t                            i_load_bank,
  input  logic                             i_swap_armed,
  input  seq_t                             i_swap_seq,
  input  seq_t                             i_next_seq,
  input  logic                             i_swap_done,
  input  seq_t                             i_swap_done_seq,
  input  logic                             i_swap_refused,
  input  logic                             i_load_busy,
  input  logic                             i_ingest_closed,
  input  logic                             i_load_done,
  input  logic                             i_load_error,
  input  load_error_e                      i_load_error_code,
  input  logic           [           31:0] i_load_crc,
  input  logic           [           31:0] i_load_cycles,
  input  logic                             i_load_start_ignored,
  input  logic                             i_count_accepted,
  input  logic                             i_count_overrun,
  input  logic                             i_count_rejected,
  input  logic                             i_count_framing,
  input  logic                             i_count_rec_sent,
  input  logic                             i_count_rec_dropped,
  input  logic                             i_count_parity,
  input  logic           [NUM_ENGINES-1:0] i_perr_valid,
  input  parity_report_t                   i_perr              [NUM_ENGINES],
  output logic                             o_csr_awready,
  output logic                             o_csr_wready,
  output logic                             o_csr_bvalid,
  output logic                             o_csr_arready,
  output logic                             o_csr_rvalid
);

  localparam int READ_STEPS = 3;

  // Offsets and fields of the register map
  localparam logic [CSR_ADDR_W-1:0] OFFSET_LOAD_CTRL = 12'h028;
  localparam logic [CSR_ADDR_W-1:0] OFFSET_SWAP_CTRL = 12'h074;
  localparam logic [CSR_ADDR_W-1:0] OFFSET_SWAP_SEQ = 12'h070;
  localparam int BANK_BIT = 10;
  localparam int LOAD_CTRL_START = 0;
  localparam int LOAD_CTRL_SHADOW = 1;
  localparam int SWAP_CTRL_ARM = 0;
  localparam int SWAP_CTRL_CANCEL = 1;

  // Cycles from a write's BVALID to START_IGNORED and to SWAP_STATUS.REFUSED
  localparam int IGNORED_DELAY = 2;
  localparam int REFUSED_DELAY = 3;

  typedef logic [NUM_REGIONS-1:0][NUM_CLASSES-1:0] class_en_t;
  typedef score_t [NUM_REGIONS-1:0][NUM_CLASSES-1:0] thresh_t;
  typedef code_t [NUM_REGIONS-1:0][NUM_CLASSES-1:0] code_set_t;

  logic [1:0] bresp;
  logic [CSR_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic hold;
  logic load_start;
  logic load_shadow;
  logic [AXI_ADDR_W-1:0] load_addr;
  logic swap_seq_write;
  seq_t swap_seq_data;
  logic swap_arm;
  logic swap_cancel;
  class_en_t [NUM_BANKS-1:0] class_en;
  thresh_t [NUM_BANKS-1:0] thresh;
  code_set_t [NUM_BANKS-1:0] code;
  logic irq;

  oph_csr #(
    .NUM_LANES(NUM_LANES_REDUCED)
  ) u_csr (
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
    .o_csr_bresp         (bresp),
    .i_csr_arvalid       (i_csr_arvalid),
    .o_csr_arready       (o_csr_arready),
    .i_csr_araddr        (i_csr_araddr),
    .o_csr_rvalid        (o_csr_rvalid),
    .i_csr_rready        (i_csr_rready),
    .o_csr_rdata         (rdata),
    .o_csr_rresp         (rresp),
    .o_hold              (hold),
    .o_load_start        (load_start),
    .o_load_shadow       (load_shadow),
    .o_load_addr         (load_addr),
    .o_swap_seq_write    (swap_seq_write),
    .o_swap_seq_data     (swap_seq_data),
    .o_swap_arm          (swap_arm),
    .o_swap_cancel       (swap_cancel),
    .i_bank_valid        (i_bank_valid),
    .i_active_bank       (i_active_bank),
    .i_bank_busy         (i_bank_busy),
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
    .i_count_accepted    (i_count_accepted),
    .i_count_overrun     (i_count_overrun),
    .i_count_rejected    (i_count_rejected),
    .i_count_framing     (i_count_framing),
    .i_count_rec_sent    (i_count_rec_sent),
    .i_count_rec_dropped (i_count_rec_dropped),
    .i_count_parity      (i_count_parity),
    .i_perr_valid        (i_perr_valid),
    .i_perr              (i_perr),
    .o_irq               (irq),
    .o_class_en          (class_en),
    .o_thresh            (thresh),
    .o_code              (code)
  );

  // Decision registers of either bank, from the register map
  function automatic logic is_decision(input logic [CSR_ADDR_W-1:0] address);
    logic [CSR_ADDR_W-1:0] offset;
    offset = address & ~(CSR_ADDR_W'(1) << BANK_BIT);
    return (offset >= 12'h100 && offset < 12'h110) || (offset >= 12'h140 && offset < 12'h150) ||
        (offset >= 12'h200 && offset < 12'h280);
  endfunction

  // Handshakes
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign aw_fire = i_csr_awvalid && o_csr_awready;
  assign w_fire  = i_csr_wvalid && o_csr_wready;
  assign b_fire  = o_csr_bvalid && i_csr_bready;
  assign ar_fire = i_csr_arvalid && o_csr_arready;
  assign r_fire  = o_csr_rvalid && i_csr_rready;

  // Requests without a response
  logic [1:0] writes_open_r;
  logic [1:0] data_open_r;
  logic [1:0] reads_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writes_open_r <= '0;
      data_open_r   <= '0;
      reads_open_r  <= '0;
    end else begin
      writes_open_r <= writes_open_r + 2'(aw_fire) - 2'(b_fire);
      data_open_r   <= data_open_r + 2'(w_fire) - 2'(b_fire);
      reads_open_r  <= reads_open_r + 2'(ar_fire) - 2'(r_fire);
    end
  end

  // The write being answered, decoded
  // The address and data buffers keep the committed write through the cycle in
  // which BVALID rises, since no new request is taken before that cycle.
  logic [CSR_ADDR_W-1:0] write_address;
  logic [CSR_DATA_W-1:0] write_bits;
  logic write_decision;
  bank_t write_bank;
  logic arm_checked_r;
  logic swap_may_come;
  logic write_held;
  logic write_waiting;
  logic b_rise;
  logic load_both;
  logic swap_both;
  logic [3:0] commands;

  assign write_address = u_csr.aw_address;
  assign write_bits = u_csr.w_data_r & {
    {8{u_csr.w_strb_r[3]}}, {8{u_csr.w_strb_r[2]}}, {8{u_csr.w_strb_r[1]}}, {8{u_csr.w_strb_r[0]}}
  };
  assign write_decision = is_decision(write_address);
  assign write_bank = write_address[BANK_BIT];
  assign swap_may_come = (i_swap_armed || arm_checked_r) && (i_swap_seq == i_next_seq);
  assign write_held = write_decision && i_bank_busy[write_bank] &&
      ((write_bank != i_active_bank) || swap_may_come);
  assign write_waiting = writes_open_r != '0 && data_open_r != '0 && !o_csr_bvalid;
  assign load_both = (write_address == OFFSET_LOAD_CTRL) && write_bits[LOAD_CTRL_START] &&
      write_bits[LOAD_CTRL_SHADOW];
  assign swap_both = (write_address == OFFSET_SWAP_CTRL) && write_bits[SWAP_CTRL_ARM] &&
      write_bits[SWAP_CTRL_CANCEL];
  assign commands = {load_start, swap_seq_write, swap_arm, swap_cancel};

  // Response state a cycle back
  logic reset_r;
  logic b_stalled_r;
  logic r_stalled_r;
  logic bvalid_r;
  logic [1:0] bresp_r;
  logic [CSR_DATA_W-1:0] rdata_r;
  logic [1:0] rresp_r;
  logic [READ_STEPS-1:0] read_line_r;
  logic write_ready_r;
  logic held_r;
  logic [3:0] commands_r;
  bank_t active_bank_r;
  logic [NUM_BANKS-1:0] bank_busy_r;
  logic swap_may_come_r;
  class_en_t [NUM_BANKS-1:0] class_en_r;
  thresh_t [NUM_BANKS-1:0] thresh_r;
  code_set_t [NUM_BANKS-1:0] code_r;
  logic [IGNORED_DELAY-1:0] load_both_line_r;
  logic [REFUSED_DELAY-1:0] swap_both_line_r;

  always_ff @(posedge i_clk) begin
    reset_r <= !i_rst_n;
    bresp_r <= bresp;
    rdata_r <= rdata;
    rresp_r <= rresp;
    active_bank_r <= i_active_bank;
    bank_busy_r <= i_bank_busy;
    swap_may_come_r <= swap_may_come;
    class_en_r <= class_en;
    thresh_r <= thresh;
    code_r <= code;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_stalled_r      <= 1'b0;
      r_stalled_r      <= 1'b0;
      bvalid_r         <= 1'b0;
      read_line_r      <= '0;
      write_ready_r    <= 1'b0;
      held_r           <= 1'b0;
      commands_r       <= '0;
      arm_checked_r    <= 1'b0;
      load_both_line_r <= '0;
      swap_both_line_r <= '0;
    end else begin
      b_stalled_r      <= o_csr_bvalid && !i_csr_bready;
      r_stalled_r      <= o_csr_rvalid && !i_csr_rready;
      bvalid_r         <= o_csr_bvalid;
      read_line_r      <= {read_line_r[READ_STEPS-2:0], ar_fire};
      write_ready_r    <= write_waiting && !write_held;
      held_r           <= write_waiting && write_held;
      commands_r       <= commands;
      arm_checked_r    <= swap_arm;
      load_both_line_r <= {load_both_line_r[IGNORED_DELAY-2:0], b_rise && load_both};
      swap_both_line_r <= {swap_both_line_r[REFUSED_DELAY-2:0], b_rise && swap_both};
    end
  end

  assign b_rise = o_csr_bvalid && !bvalid_r;

  // Decision registers of a bank with events in flight change only while it is
  // active with no swap that could make it inactive as the write takes effect
  logic [NUM_BANKS-1:0] bank_open_r;
  logic [NUM_BANKS-1:0] bank_kept;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank_kept
    assign bank_open_r[bank] = !bank_busy_r[bank] ||
        (active_bank_r == bank_t'(bank) && !swap_may_come_r);
    assign bank_kept[bank] = bank_open_r[bank] ||
        (class_en[bank] == class_en_r[bank] && thresh[bank] == thresh_r[bank] &&
         code[bank] == code_r[bank]);
  end

  // Counters of the counter table, with the cycle of a COUNT_CLEAR write taking effect
  localparam int COUNTERS = 7;
  localparam logic [CSR_ADDR_W-1:0] COUNT_CLEAR_ADDRESS = 12'h060;
  // ACCEPTED and REC_SENT wrap, the others saturate
  localparam logic [COUNTERS-1:0] COUNTER_WRAPS = 7'b001_0001;

  logic [COUNTERS-1:0] increments;
  logic [COUNTERS-1:0][CSR_DATA_W-1:0] count_values;

  assign increments = {
    i_count_parity,
    i_count_rec_dropped,
    i_count_rec_sent,
    i_count_framing,
    i_count_rejected,
    i_count_overrun,
    i_count_accepted
  };

  for (genvar i = 0; i < COUNTERS; i++) begin : gen_count_value
    assign count_values[i] = u_csr.gen_counter[i].u_counter.o_count;
  end

  // Word address, counter bits and byte 0 strobe of the last write
  logic [CSR_ADDR_W-1:2] write_word_r;
  logic [COUNTERS-1:0] write_bits_r;
  logic write_byte0_r;
  logic b_fire_r;
  logic [COUNTERS-1:0] increments_r;
  logic [COUNTERS-1:0][CSR_DATA_W-1:0] count_values_r;

  always_ff @(posedge i_clk) begin
    if (aw_fire) write_word_r <= i_csr_awaddr[CSR_ADDR_W-1:2];
    if (w_fire) begin
      write_bits_r  <= i_csr_wdata[COUNTERS-1:0];
      write_byte0_r <= i_csr_wstrb[0];
    end
    increments_r   <= increments;
    count_values_r <= count_values;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_fire_r <= 1'b0;
    end else begin
      b_fire_r <= b_fire;
    end
  end

  // A write takes effect in the first cycle of its response
  logic write_effect;
  logic [COUNTERS-1:0] count_clear;

  assign write_effect = o_csr_bvalid && (!bvalid_r || b_fire_r);
  assign count_clear = (write_effect && write_byte0_r &&
                        write_word_r == COUNT_CLEAR_ADDRESS[CSR_ADDR_W-1:2]) ? write_bits_r : '0;

`ifdef FORMAL
  // Start in reset
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  reset_first_m :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // A load ends either done or in error
  load_end_m :
  assume property (@(posedge i_clk) !(i_load_done && i_load_error));

  // Every response answers a request, and no request waits on a second one
  b_request_p :
  assert property (@(posedge i_clk) !i_rst_n || !o_csr_bvalid ||
                   (writes_open_r != '0 && data_open_r != '0));

  write_open_p :
  assert property (@(posedge i_clk) !i_rst_n || (writes_open_r <= 2'd2 && data_open_r <= 2'd2));

  r_request_p :
  assert property (@(posedge i_clk) !i_rst_n || !o_csr_rvalid || reads_open_r == 2'd1);

  read_open_p :
  assert property (@(posedge i_clk) !i_rst_n || reads_open_r <= 2'd1);

  // Responses hold until taken
  b_held_p :
  assert property (@(posedge i_clk) !i_rst_n || !b_stalled_r || (o_csr_bvalid && bresp == bresp_r));

  r_held_p :
  assert property (@(posedge i_clk) !i_rst_n || !r_stalled_r ||
                   (o_csr_rvalid && rdata == rdata_r && rresp == rresp_r));

  // No transfer is accepted or offered in the cycle after a reset cycle
  reset_quiet_p :
  assert property (@(posedge i_clk) init_r || !reset_r ||
                   !(o_csr_awready || o_csr_wready || o_csr_arready || o_csr_bvalid ||
                     o_csr_rvalid));

  // A read answers READ_STEPS cycles after its address, a complete write that is
  // not held in the next cycle
  read_latency_p :
  assert property (@(posedge i_clk) !i_rst_n || !read_line_r[READ_STEPS-1] || o_csr_rvalid);

  write_latency_p :
  assert property (@(posedge i_clk) !i_rst_n || !write_ready_r || o_csr_bvalid);

  // A held write never completes while its bank is inactive and busy, or may
  // become so as the write takes effect
  write_hold_p :
  assert property (@(posedge i_clk) !i_rst_n || !b_rise || !write_decision ||
                   bank_open_r[write_bank]);

  bank_kept_p :
  assert property (@(posedge i_clk) !i_rst_n || reset_r || bank_kept == '1);

  // Requests go with a write response, one at a time and never in consecutive cycles
  command_p :
  assert property (@(posedge i_clk) !i_rst_n || commands == '0 ||
                   (b_rise && commands_r == '0 && (commands & (commands - 4'd1)) == '0));

  // LOAD_CTRL and SWAP_CTRL with both bits start nothing and are refused
  load_both_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((!(b_rise && load_both) || !load_start) &&
                    (!load_both_line_r[IGNORED_DELAY-1] || u_csr.start_ignored_r)));

  swap_both_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((!(b_rise && swap_both) || (!swap_arm && !swap_cancel)) &&
                    (!swap_both_line_r[REFUSED_DELAY-1] ||
                     (u_csr.swap_refused_r && u_csr.irq_status_r[IRQ_SWAP_ERR]))));

  // Each request matches the write it answers
  request_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((!load_start ||
                     (write_address == OFFSET_LOAD_CTRL && load_shadow ==
                      write_bits[LOAD_CTRL_SHADOW] && load_shadow != write_bits[LOAD_CTRL_START]))
                    && (!swap_seq_write || write_address == OFFSET_SWAP_SEQ) &&
                    (!swap_arm || (write_address == OFFSET_SWAP_CTRL &&
                                   write_bits[SWAP_CTRL_ARM] && !write_bits[SWAP_CTRL_CANCEL])) &&
                    (!swap_cancel || (write_address == OFFSET_SWAP_CTRL &&
                                      !write_bits[SWAP_CTRL_ARM] && write_bits[SWAP_CTRL_CANCEL]))));

  // Strengthen the induction
  write_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (writes_open_r == 2'(u_csr.aw_full_r) + 2'(u_csr.bvalid_r) &&
                    data_open_r == 2'(u_csr.w_full_r) + 2'(u_csr.bvalid_r) &&
                    (!u_csr.aw_full_r || (u_csr.aw_decision_r == write_decision &&
                                          u_csr.aw_bank_r == write_bank))));

  read_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (reads_open_r == 2'(u_csr.read_busy_r) &&
                    u_csr.read_step1_r == read_line_r[0] && u_csr.read_step2_r == read_line_r[1] &&
                    (!read_line_r[2] || u_csr.rvalid_r) &&
                    2'(read_line_r[0]) + 2'(read_line_r[1]) + 2'(u_csr.rvalid_r) ==
                    2'(u_csr.read_busy_r)));

  // Counters step by one, stop or wrap at all ones, and a clear keeps an increment of its cycle
  for (genvar i = 0; i < COUNTERS; i++) begin : gen_count_formal
    count_hold_p :
    assert property (@(posedge i_clk) !i_rst_n || reset_r || count_clear[i] || increments_r[i] ||
                     count_values[i] == count_values_r[i]);

    count_step_p :
    assert property (@(posedge i_clk) !i_rst_n || reset_r || count_clear[i] || !increments_r[i] ||
                     &count_values_r[i] || count_values[i] == count_values_r[i] + 1'b1);

    count_limit_p :
    assert property (@(posedge i_clk) !i_rst_n || reset_r || count_clear[i] || !increments_r[i] ||
                     !(&count_values_r[i]) ||
                     count_values[i] == (COUNTER_WRAPS[i] ? '0 : '1));

    count_clear_p :
    assert property (@(posedge i_clk) !i_rst_n || reset_r || !count_clear[i] ||
                     count_values[i] == CSR_DATA_W'(increments_r[i]));

    count_clear_increment_c :
    cover property (@(posedge i_clk) i_rst_n && !reset_r && count_clear[i] && increments_r[i]);
  end

  // Tie the captured write to the block's own address and data buffers
  write_held_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((!u_csr.aw_full_r || u_csr.aw_word_r == write_word_r) &&
                    (!u_csr.w_full_r ||
                     (write_bits_r == u_csr.w_data_r[COUNTERS-1:0] &&
                      write_byte0_r == u_csr.w_strb_r[0]))));

  // Reachability of the checked events
  read_c :
  cover property (@(posedge i_clk) i_rst_n && r_fire && !reset_r);

  write_c :
  cover property (@(posedge i_clk) i_rst_n && b_fire && writes_open_r == 2'd2);

  held_c :
  cover property (@(posedge i_clk) i_rst_n && held_r && write_waiting && !write_held);
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // A load ends either done or in error
  load_end_m :
  assume property (!(i_load_done && i_load_error));

  // Every response answers a request, and no request waits on a second one
  b_request_p :
  assert property (o_csr_bvalid |-> writes_open_r != '0 && data_open_r != '0)
  else $error("oph_formal_csr: write response without a request");

  write_open_p :
  assert property (writes_open_r <= 2'd2 && data_open_r <= 2'd2)
  else $error("oph_formal_csr: %0d addresses and %0d data open", writes_open_r, data_open_r);

  r_request_p :
  assert property (o_csr_rvalid |-> reads_open_r == 2'd1)
  else $error("oph_formal_csr: read response with %0d reads open", reads_open_r);

  read_open_p :
  assert property (ar_fire |-> reads_open_r == '0)
  else $error("oph_formal_csr: second read taken before the first was answered");

  // Responses hold until taken
  b_held_p :
  assert property (i_rst_n && (o_csr_bvalid && !i_csr_bready) |=> o_csr_bvalid && $stable(bresp))
  else $error("oph_formal_csr: BVALID or BRESP moved before BREADY");

  r_held_p :
  assert property (i_rst_n && (o_csr_rvalid && !i_csr_rready) |=> o_csr_rvalid && $stable(
    rdata
  ) && $stable(
    rresp
  ))
  else $error("oph_formal_csr: RVALID, RDATA or RRESP moved before RREADY");

  // No transfer is accepted or offered in the cycle after a reset cycle
  reset_quiet_p :
  assert property (disable iff (1'b0) !i_rst_n |=>
                   !(o_csr_awready || o_csr_wready || o_csr_arready || o_csr_bvalid ||
                     o_csr_rvalid))
  else $error("oph_formal_csr: port active after a reset cycle");

  // A read answers READ_STEPS cycles after its address, a complete write that is
  // not held in the next cycle
  read_latency_p :
  assert property (i_rst_n && ar_fire |-> ##READ_STEPS o_csr_rvalid)
  else $error("oph_formal_csr: read not answered %0d cycles after its address", READ_STEPS);

  write_latency_p :
  assert property (write_ready_r |-> o_csr_bvalid)
  else $error("oph_formal_csr: complete write not answered");

  // A held write never completes while its bank is inactive and busy, or may
  // become so as the write takes effect
  write_hold_p :
  assert property (b_rise && write_decision |-> bank_open_r[write_bank])
  else $error("oph_formal_csr: write to bank %0d answered with its events in flight", write_bank);

  bank_kept_p :
  assert property (i_rst_n && !reset_r |-> bank_kept == '1)
  else $error("oph_formal_csr: decision registers of a busy inactive bank changed");

  // Requests go with a write response, one at a time and never in consecutive cycles
  command_p :
  assert property (commands != '0 |-> b_rise && $onehot(commands) && $past(commands) == '0)
  else $error("oph_formal_csr: request %b outside its write response", commands);

  // LOAD_CTRL and SWAP_CTRL with both bits start nothing and are refused
  load_both_p :
  assert property (b_rise && load_both |-> !load_start ##IGNORED_DELAY u_csr.start_ignored_r)
  else $error("oph_formal_csr: LOAD_CTRL with both bits not ignored");

  swap_both_p :
  assert property (b_rise && swap_both |-> !swap_arm && !swap_cancel ##REFUSED_DELAY
                   u_csr.swap_refused_r && u_csr.irq_status_r[IRQ_SWAP_ERR])
  else $error("oph_formal_csr: SWAP_CTRL with both bits not refused");

  // Each request matches the write it answers
  request_match_p :
  assert property ((!load_start || (write_address == OFFSET_LOAD_CTRL &&
                                    load_shadow == write_bits[LOAD_CTRL_SHADOW] &&
                                    load_shadow != write_bits[LOAD_CTRL_START])) &&
                   (!swap_seq_write || write_address == OFFSET_SWAP_SEQ) &&
                   (!swap_arm || (write_address == OFFSET_SWAP_CTRL &&
                                  write_bits[SWAP_CTRL_ARM] && !write_bits[SWAP_CTRL_CANCEL])) &&
                   (!swap_cancel || (write_address == OFFSET_SWAP_CTRL &&
                                     !write_bits[SWAP_CTRL_ARM] && write_bits[SWAP_CTRL_CANCEL])))
  else $error("oph_formal_csr: request %b differs from the write it answers", commands);
  // Move each counter near its limit now and then, because random traffic never takes it there.
  // A deposit waits for an edge that left the counter alone, so that the counter's own assertions
  // hold, and the checks here skip the edge that follows it.
  logic [CSR_DATA_W-1:0] deposit_value[COUNTERS];
  logic deposited[COUNTERS] = '{default: 1'b0};
  int limits_seen = 0;
  int limit_clears_seen = 0;

  for (genvar i = 0; i < COUNTERS; i++) begin : gen_count_deposit
    logic touched_r;

    always @(posedge i_clk) begin
      touched_r <= u_csr.gen_counter[i].u_counter.i_increment ||
          u_csr.gen_counter[i].u_counter.i_clear;
    end

    always @(negedge i_clk) begin
      deposited[i] = 1'b0;
      if (i_rst_n && !touched_r && !(&count_values[i]) && $urandom_range(299) == 0) begin
        deposited[i] = 1'b1;
        deposit_value[i] = '1 - CSR_DATA_W'($urandom_range(3));
        force u_csr.gen_counter[i].u_counter.count_r = deposit_value[i];
        #1;
        release u_csr.gen_counter[i].u_counter.count_r;
      end
    end
  end

  // Counters step by one, stop or wrap at all ones, and a clear keeps an increment of its cycle
  for (genvar i = 0; i < COUNTERS; i++) begin : gen_count_simulation
    count_hold_p :
    assert property (!reset_r && !deposited[i] && !count_clear[i] && !increments_r[i] |->
                     count_values[i] == count_values_r[i])
    else $error("oph_formal_csr: counter %0d moved without an increment", i);

    count_step_p :
    assert property (!reset_r && !deposited[i] && !count_clear[i] && increments_r[i] &&
                     !(&count_values_r[i]) |->
                     count_values[i] == count_values_r[i] + 1'b1)
    else
      $error("oph_formal_csr: counter %0d did not step from 0x%08h", i, $sampled(count_values_r[i]));

    count_limit_p :
    assert property (!reset_r && !deposited[i] && !count_clear[i] && increments_r[i] &&
                     &count_values_r[i] |->
                     count_values[i] == (COUNTER_WRAPS[i] ? '0 : '1))
    else $error("oph_formal_csr: counter %0d reads 0x%08h after an increment at the limit", i,
                $sampled(count_values[i]));

    count_clear_p :
    assert property (!reset_r && !deposited[i] && count_clear[i] |->
                     count_values[i] == CSR_DATA_W'(increments_r[i]))
    else
      $error("oph_formal_csr: counter %0d reads 0x%08h after a clear", i, $sampled(count_values[i]));
  end

  // Count the increments at the limit for the testbench's minimum
  always @(posedge i_clk) begin
    if (i_rst_n && !reset_r) begin
      for (int i = 0; i < COUNTERS; i++) begin
        if (!deposited[i] && increments_r[i] && &count_values_r[i]) begin
          limits_seen++;
          if (count_clear[i]) limit_clears_seen++;
        end
      end
    end
  end
`endif

endmodule
