// Netlist wrapper for the top-level testbench

module oph_top
  import oph_pkg::*;
#(
  parameter int NUM_LANES = NUM_LANES_FULL
) (
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  logic                      i_feat_tvalid,
  output logic                      o_feat_tready,
  input  logic    [AXIS_DATA_W-1:0] i_feat_tdata,
  input  logic    [FEAT_USER_W-1:0] i_feat_tuser,
  input  logic                      i_feat_tlast,
  output logic                      o_trig_valid,
  output seq_t                      o_trig_seq,
  output coord_t                    o_trig_coord,
  output region_t                   o_trig_region,
  output class_t                    o_trig_class,
  output score_t                    o_trig_score,
  output code_t                     o_trig_code,
  output logic                      o_trig_pass,
  output logic                      o_trig_parity_err,
  output logic                      o_trig_limited,
  input  logic                      i_ch2_tvalid,
  output logic                      o_ch2_tready,
  input  logic    [AXIS_DATA_W-1:0] i_ch2_tdata,
  input  logic    [FEAT_USER_W-1:0] i_ch2_tuser,
  input  logic                      i_ch2_tlast,
  output logic                      o_rec_tvalid,
  input  logic                      i_rec_tready,
  output logic    [AXIS_DATA_W-1:0] o_rec_tdata,
  output logic                      o_rec_tlast,
  output logic                      o_dram_arvalid,
  input  logic                      i_dram_arready,
  output logic    [   AXI_ID_W-1:0] o_dram_arid,
  output logic    [ AXI_ADDR_W-1:0] o_dram_araddr,
  output logic    [            7:0] o_dram_arlen,
  output logic    [            2:0] o_dram_arsize,
  output logic    [            1:0] o_dram_arburst,
  input  logic                      i_dram_rvalid,
  output logic                      o_dram_rready,
  input  logic    [   AXI_ID_W-1:0] i_dram_rid,
  input  logic    [ AXI_DATA_W-1:0] i_dram_rdata,
  input  logic    [            1:0] i_dram_rresp,
  input  logic                      i_dram_rlast,
  input  logic                      i_csr_awvalid,
  output logic                      o_csr_awready,
  input  logic    [ CSR_ADDR_W-1:0] i_csr_awaddr,
  input  logic                      i_csr_wvalid,
  output logic                      o_csr_wready,
  input  logic    [ CSR_DATA_W-1:0] i_csr_wdata,
  input  logic    [            3:0] i_csr_wstrb,
  output logic                      o_csr_bvalid,
  input  logic                      i_csr_bready,
  output logic    [            1:0] o_csr_bresp,
  input  logic                      i_csr_arvalid,
  output logic                      o_csr_arready,
  input  logic    [ CSR_ADDR_W-1:0] i_csr_araddr,
  output logic                      o_csr_rvalid,
  input  logic                      i_csr_rready,
  output logic    [ CSR_DATA_W-1:0] o_csr_rdata,
  output logic    [            1:0] o_csr_rresp,
  output logic                      o_irq
);

  // Synthesized or routed netlist, top renamed
  oph_gates_netlist u_netlist (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_feat_tvalid    (i_feat_tvalid),
    .o_feat_tready    (o_feat_tready),
    .i_feat_tdata     (i_feat_tdata),
    .i_feat_tuser     (i_feat_tuser),
    .i_feat_tlast     (i_feat_tlast),
    .o_trig_valid     (o_trig_valid),
    .o_trig_seq       (o_trig_seq),
    .o_trig_coord     (o_trig_coord),
    .o_trig_region    (o_trig_region),
    .o_trig_class     (o_trig_class),
    .o_trig_score     (o_trig_score),
    .o_trig_code      (o_trig_code),
    .o_trig_pass      (o_trig_pass),
    .o_trig_parity_err(o_trig_parity_err),
    .o_trig_limited   (o_trig_limited),
    .i_ch2_tvalid     (i_ch2_tvalid),
    .o_ch2_tready     (o_ch2_tready),
    .i_ch2_tdata      (i_ch2_tdata),
    .i_ch2_tuser      (i_ch2_tuser),
    .i_ch2_tlast      (i_ch2_tlast),
    .o_rec_tvalid     (o_rec_tvalid),
    .i_rec_tready     (i_rec_tready),
    .o_rec_tdata      (o_rec_tdata),
    .o_rec_tlast      (o_rec_tlast),
    .o_dram_arvalid   (o_dram_arvalid),
    .i_dram_arready   (i_dram_arready),
    .o_dram_arid      (o_dram_arid),
    .o_dram_araddr    (o_dram_araddr),
    .o_dram_arlen     (o_dram_arlen),
    .o_dram_arsize    (o_dram_arsize),
    .o_dram_arburst   (o_dram_arburst),
    .i_dram_rvalid    (i_dram_rvalid),
    .o_dram_rready    (o_dram_rready),
    .i_dram_rid       (i_dram_rid),
    .i_dram_rdata     (i_dram_rdata),
    .i_dram_rresp     (i_dram_rresp),
    .i_dram_rlast     (i_dram_rlast),
    .i_csr_awvalid    (i_csr_awvalid),
    .o_csr_awready    (o_csr_awready),
    .i_csr_awaddr     (i_csr_awaddr),
    .i_csr_wvalid     (i_csr_wvalid),
    .o_csr_wready     (o_csr_wready),
    .i_csr_wdata      (i_csr_wdata),
    .i_csr_wstrb      (i_csr_wstrb),
    .o_csr_bvalid     (o_csr_bvalid),
    .i_csr_bready     (i_csr_bready),
    .o_csr_bresp      (o_csr_bresp),
    .i_csr_arvalid    (i_csr_arvalid),
    .o_csr_arready    (o_csr_arready),
    .i_csr_araddr     (i_csr_araddr),
    .o_csr_rvalid     (o_csr_rvalid),
    .i_csr_rready     (i_csr_rready),
    .o_csr_rdata      (o_csr_rdata),
    .o_csr_rresp      (o_csr_rresp),
    .o_irq            (o_irq)
  );

  // Give the backdoor paths of the testbench a target
  // The testbench names the model RAMs through the RTL hierarchy. Each stub stops the run
  // when it is called, so a test that needs the backdoor fails on the netlist.
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : gen_engine
    if (1) begin : u_engine
      for (genvar l = 0; l < NUM_LANES; l++) begin : gen_lane
        if (1) begin : u_lane
          for (genvar k = 0; k < DEPTH; k++) begin : gen_level
            for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank
              oph_gates_backdoor u_ram ();
            end
          end
        end
        if (1) begin : u_leaf
          for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank
            oph_gates_backdoor u_ram ();
          end
        end
      end
    end
  end

  // Give the register block probes of the testbench a target
  // The counter pulses and walk reports stay low and the counters take no deposit, so a test
  // that needs them fails on the netlist.
  if (1) begin : u_csr
    localparam int COUNTERS = 24;
    logic i_count_accepted = 1'b0;
    logic i_count_overrun = 1'b0;
    logic i_count_rejected = 1'b0;
    logic i_count_framing = 1'b0;
    logic i_count_rec_sent = 1'b0;
    logic i_count_rec_dropped = 1'b0;
    logic i_count_uncorrectable = 1'b0;
    logic i_count_corrected = 1'b0;
    logic [NUM_ENGINES-1:0] i_ue_valid = '0;
    logic [NUM_ENGINES-1:0] i_ce_valid = '0;
    bucket_mask_t i_count_limited = '0;
    logic i_count_ch2_matched = 1'b0;
    logic i_count_ch2_missed = 1'b0;
    ch2_count_t i_count_ch2_expired = '0;
    logic i_count_ch2_discarded = 1'b0;
    logic i_count_ch2_dropped = 1'b0;
    logic i_count_ch2_framing = 1'b0;
    if (1) begin : u_counters
      for (genvar i = 0; i < COUNTERS; i++) begin : gen_counter
        if (1) begin : u_counter
          logic [31:0] count_r;
        end
      end
    end
  end

  // Give the register settings that the register-map test follows a target
  // They stay unknown, so a test that follows them fails on the netlist.
  limit_maps_t limit_map;
  bucket_mask_t limit_enable;
  limit_period_t [NUM_BUCKETS-1:0] limit_period;
  bucket_mask_t limit_period_write;
  limit_burst_t [NUM_BUCKETS-1:0] limit_burst;
  logic [CH2_SETTING_COPIES-1:0] ch2_enable;
  logic [BEAT_W-1:0] ch2_beat;
  ch2_tolerance_t ch2_tol_x;
  ch2_tolerance_t ch2_tol_y;
  ch2_age_t [CH2_SETTING_COPIES-1:0] ch2_age;

  // Check the control outputs for X
  oph_gates_xcheck u_xcheck (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_control({
      o_feat_tready,
      o_ch2_tready,
      o_trig_valid,
      o_rec_tvalid,
      o_dram_arvalid,
      o_dram_rready,
      o_csr_awready,
      o_csr_wready,
      o_csr_arready,
      o_csr_bvalid,
      o_csr_rvalid,
      o_irq
    })
  );

endmodule
