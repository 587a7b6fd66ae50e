// Ophiuroid-BDT top-level testbench

module oph_tb_top
  import oph_pkg::*;
  import oph_tb_top_pkg::*;
#(
  parameter int NUM_LANES = 32
);

  timeunit 1ps; timeprecision 1ps;

  localparam int CLOCK_HIGH_PS = 870;
  localparam int CLOCK_LOW_PS = 869;
  localparam int DRAM_LATENCY = 300;
  localparam int LOAD_TIMEOUT = 80000;
  localparam int IDLE_TIMEOUT = 400000;
  localparam int RECORD_QUIET_CYCLES = 40;
  localparam int PROGRESS_CYCLES = 100000;
  localparam int LOAD_TIME_LIMIT = 24000;
  localparam int SPEC_LATENCY = 74;
  localparam int COUNTERS = 24;
  localparam int LEGACY_COUNTERS = 7;
  localparam int COUNTER_ACCEPTED = 0;
  localparam int COUNTER_OVERRUN = 1;
  localparam int COUNTER_REJECTED = 2;
  localparam int COUNTER_FRAMING = 3;
  localparam int COUNTER_REC_SENT = 4;
  localparam int COUNTER_REC_DROPPED = 5;
  localparam int COUNTER_UNCORRECTABLE = 6;
  localparam int COUNTER_CORRECTED = 7;
  localparam int COUNTER_SCRUB_CE = 8;
  localparam int COUNTER_SCRUB_UE = 9;
  localparam int COUNTER_LIMIT = 10;
  localparam int COUNTER_CH2_MATCHED = 18;
  localparam int COUNTER_CH2_MISSED = 19;
  localparam int COUNTER_CH2_EXPIRED = 20;
  localparam int COUNTER_CH2_DISCARDED = 21;
  localparam int COUNTER_CH2_DROPPED = 22;
  localparam int COUNTER_CH2_FRAMING = 23;
  localparam logic [31:0] ALL_COUNTERS = 32'hFF_FFFF;
  localparam logic [31:0] ALL_CAUSES = 32'h3FFF;
  localparam logic [31:0] SPEC_VERSION = 32'h0001_0006;
  localparam logic [31:0] HIST_CTRL_RESET = 32'h30;
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;

  // Register map from the C header
  import "DPI-C" function int oph_reg(input string name);
  import "DPI-C" function int oph_reg_at(
    input string name,
    input int i,
    input int j
  );
  import "DPI-C" function int oph_field(input string name);

  // Clock, reset and cycle count
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always begin
    #(CLOCK_LOW_PS);
    clk = 1'b1;
    #(CLOCK_HIGH_PS);
    clk = 1'b0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Feature stream
  logic feat_tvalid;
  logic feat_tready;
  logic [AXIS_DATA_W-1:0] feat_tdata;
  logic [FEAT_USER_W-1:0] feat_tuser;
  logic feat_tlast;
  int stream_index;
  int stream_outcome;
  int stream_beat;

  // Trigger port
  logic trig_valid;
  seq_t trig_seq;
  coord_t trig_coord;
  region_t trig_region;
  class_t trig_class;
  score_t trig_score;
  code_t trig_code;
  logic trig_pass;
  logic trig_parity_err;
  logic trig_limited;
  trigger_t trig;

  // Second channel stream
  logic ch2_tvalid;
  logic ch2_tready;
  logic [AXIS_DATA_W-1:0] ch2_tdata;
  logic [FEAT_USER_W-1:0] ch2_tuser;
  logic ch2_tlast;
  int ch2_index;
  int ch2_outcome;
  int ch2_beat;

  // Record stream
  logic rec_tvalid;
  logic rec_tready;
  logic [AXIS_DATA_W-1:0] rec_tdata;
  logic rec_tlast;

  // DRAM read port
  logic dram_arvalid;
  logic dram_arready;
  logic [AXI_ID_W-1:0] dram_arid;
  logic [AXI_ADDR_W-1:0] dram_araddr;
  logic [7:0] dram_arlen;
  logic [2:0] dram_arsize;
  logic [1:0] dram_arburst;
  logic dram_rvalid;
  logic dram_rready;
  logic [AXI_ID_W-1:0] dram_rid;
  logic [AXI_DATA_W-1:0] dram_rdata;
  logic [1:0] dram_rresp;
  logic dram_rlast;

  // Register port
  logic csr_awvalid;
  logic csr_awready;
  logic [CSR_ADDR_W-1:0] csr_awaddr;
  logic csr_wvalid;
  logic csr_wready;
  logic [CSR_DATA_W-1:0] csr_wdata;
  logic [3:0] csr_wstrb;
  logic csr_bvalid;
  logic csr_bready;
  logic [1:0] csr_bresp;
  logic csr_arvalid;
  logic csr_arready;
  logic [CSR_ADDR_W-1:0] csr_araddr;
  logic csr_rvalid;
  logic csr_rready;
  logic [CSR_DATA_W-1:0] csr_rdata;
  logic [1:0] csr_rresp;
  logic irq;

  // Scoreboard and trigger monitor links
  logic accept_valid;
  longint accept_cycle;
  logic accept_maybe;
  int accept_tag;
  logic match_valid;
  int match_tag;
  int match_latency;
  trigger_t match_trig;
  logic drop_valid;
  int drop_tag;

  oph_top #(
    .NUM_LANES(NUM_LANES)
  ) u_dut (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_feat_tvalid    (feat_tvalid),
    .o_feat_tready    (feat_tready),
    .i_feat_tdata     (feat_tdata),
    .i_feat_tuser     (feat_tuser),
    .i_feat_tlast     (feat_tlast),
    .o_trig_valid     (trig_valid),
    .o_trig_seq       (trig_seq),
    .o_trig_coord     (trig_coord),
    .o_trig_region    (trig_region),
    .o_trig_class     (trig_class),
    .o_trig_score     (trig_score),
    .o_trig_code      (trig_code),
    .o_trig_pass      (trig_pass),
    .o_trig_parity_err(trig_parity_err),
    .o_trig_limited   (trig_limited),
    .i_ch2_tvalid     (ch2_tvalid),
    .o_ch2_tready     (ch2_tready),
    .i_ch2_tdata      (ch2_tdata),
    .i_ch2_tuser      (ch2_tuser),
    .i_ch2_tlast      (ch2_tlast),
    .o_rec_tvalid     (rec_tvalid),
    .i_rec_tready     (rec_tready),
    .o_rec_tdata      (rec_tdata),
    .o_rec_tlast      (rec_tlast),
    .o_dram_arvalid   (dram_arvalid),
    .i_dram_arready   (dram_arready),
    .o_dram_arid      (dram_arid),
    .o_dram_araddr    (dram_araddr),
    .o_dram_arlen     (dram_arlen),
    .o_dram_arsize    (dram_arsize),
    .o_dram_arburst   (dram_arburst),
    .i_dram_rvalid    (dram_rvalid),
    .o_dram_rready    (dram_rready),
    .i_dram_rid       (dram_rid),
    .i_dram_rdata     (dram_rdata),
    .i_dram_rresp     (dram_rresp),
    .i_dram_rlast     (dram_rlast),
    .i_csr_awvalid    (csr_awvalid),
    .o_csr_awready    (csr_awready),
    .i_csr_awaddr     (csr_awaddr),
    .i_csr_wvalid     (csr_wvalid),
    .o_csr_wready     (csr_wready),
    .i_csr_wdata      (csr_wdata),
    .i_csr_wstrb      (csr_wstrb),
    .o_csr_bvalid     (csr_bvalid),
    .i_csr_bready     (csr_bready),
    .o_csr_bresp      (csr_bresp),
    .i_csr_arvalid    (csr_arvalid),
    .o_csr_arready    (csr_arready),
    .i_csr_araddr     (csr_araddr),
    .o_csr_rvalid     (csr_rvalid),
    .i_csr_rready     (csr_rready),
    .o_csr_rdata      (csr_rdata),
    .o_csr_rresp      (csr_rresp),
    .o_irq            (irq)
  );

  oph_tb_stream u_stream (
    .i_clk    (clk),
    .i_rst_n  (rst_n),
    .i_cycle  (cycle),
    .o_tvalid (feat_tvalid),
    .i_tready (feat_tready),
    .o_tdata  (feat_tdata),
    .o_tuser  (feat_tuser),
    .o_tlast  (feat_tlast),
    .o_index  (stream_index),
    .o_outcome(stream_outcome),
    .o_beat   (stream_beat)
  );

  // The second channel's records are two-beat lines played by a second stream source
  oph_tb_stream u_ch2_stream (
    .i_clk    (clk),
    .i_rst_n  (rst_n),
    .i_cycle  (cycle),
    .o_tvalid (ch2_tvalid),
    .i_tready (ch2_tready),
    .o_tdata  (ch2_tdata),
    .o_tuser  (ch2_tuser),
    .o_tlast  (ch2_tlast),
    .o_index  (ch2_index),
    .o_outcome(ch2_outcome),
    .o_beat   (ch2_beat)
  );

  oph_tb_dram #(
    .READ_LATENCY(DRAM_LATENCY)
  ) u_dram (
    .i_clk    (clk),
    .i_rst_n  (rst_n),
    .i_cycle  (cycle),
    .i_arvalid(dram_arvalid),
    .o_arready(dram_arready),
    .i_arid   (dram_arid),
    .i_araddr (dram_araddr),
    .i_arlen  (dram_arlen),
    .i_arsize (dram_arsize),
    .i_arburst(dram_arburst),
    .o_rvalid (dram_rvalid),
    .i_rready (dram_rready),
    .o_rid    (dram_rid),
    .o_rdata  (dram_rdata),
    .o_rresp  (dram_rresp),
    .o_rlast  (dram_rlast)
  );

  oph_tb_host u_host (
    .i_clk    (clk),
    .i_rst_n  (rst_n),
    .i_cycle  (cycle),
    .o_awvalid(csr_awvalid),
    .i_awready(csr_awready),
    .o_awaddr (csr_awaddr),
    .o_wvalid (csr_wvalid),
    .i_wready (csr_wready),
    .o_wdata  (csr_wdata),
    .o_wstrb  (csr_wstrb),
    .i_bvalid (csr_bvalid),
    .o_bready (csr_bready),
    .i_bresp  (csr_bresp),
    .o_arvalid(csr_arvalid),
    .i_arready(csr_arready),
    .o_araddr (csr_araddr),
    .i_rvalid (csr_rvalid),
    .o_rready (csr_rready),
    .i_rdata  (csr_rdata),
    .i_rresp  (csr_rresp)
  );

  oph_tb_sink u_sink (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_cycle (cycle),
    .i_tvalid(rec_tvalid),
    .o_tready(rec_tready),
    .i_tdata (rec_tdata),
    .i_tlast (rec_tlast)
  );

  assign trig.seq = trig_seq;
  assign trig.coord = trig_coord;
  assign trig.region = trig_region;
  assign trig.class_index = trig_class;
  assign trig.score = trig_score;
  assign trig.code = trig_code;
  assign trig.pass = trig_pass;
  assign trig.parity_error = trig_parity_err;

  oph_tb_trigger u_trig (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_cycle        (cycle),
    .i_trig_valid   (trig_valid),
    .i_trig         (trig),
    .i_accept_valid (accept_valid),
    .i_accept_cycle (accept_cycle),
    .i_accept_maybe (accept_maybe),
    .i_accept_tag   (accept_tag),
    .o_match_valid  (match_valid),
    .o_match_tag    (match_tag),
    .o_match_latency(match_latency),
    .o_match_trig   (match_trig),
    .o_drop_valid   (drop_valid),
    .o_drop_tag     (drop_tag)
  );

  oph_tb_scoreboard u_sb (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_cycle        (cycle),
    .i_feat_tvalid  (feat_tvalid),
    .i_feat_tready  (feat_tready),
    .i_feat_tuser   (feat_tuser),
    .i_feat_tlast   (feat_tlast),
    .i_event_index  (stream_index),
    .i_event_outcome(stream_outcome),
    .o_accept_valid (accept_valid),
    .o_accept_cycle (accept_cycle),
    .o_accept_maybe (accept_maybe),
    .o_accept_tag   (accept_tag),
    .i_match_valid  (match_valid),
    .i_match_tag    (match_tag),
    .i_match_latency(match_latency),
    .i_match_trig   (match_trig),
    .i_drop_valid   (drop_valid),
    .i_drop_tag     (drop_tag),
    .i_rec_tvalid   (rec_tvalid),
    .i_rec_tready   (rec_tready),
    .i_rec_tdata    (rec_tdata),
    .i_rec_tlast    (rec_tlast)
  );

  // -------------------------------------------------------------------------
  // Port checks

  logic reset_seen = 1'b0;
  logic reset_sampled;
  int   errors = 0;

  function automatic void fail(input string message);
    errors++;
    $error("tb: %s", message);
  endfunction

  // Outputs during reset and TREADY after it
  always @(posedge clk) begin
    if (reset_seen) begin
      if (!reset_sampled) begin
        if (feat_tready !== 1'b0 || csr_awready !== 1'b0 || csr_wready !== 1'b0
            || csr_arready !== 1'b0 || dram_rready !== 1'b0) begin
          fail($sformatf("a ready is high in the cycle after a reset edge, cycle %0d", cycle));
        end
        if (trig_valid !== 1'b0 || rec_tvalid !== 1'b0 || dram_arvalid !== 1'b0
            || csr_bvalid !== 1'b0 || csr_rvalid !== 1'b0 || irq !== 1'b0) begin
          fail($sformatf(
               "a valid or o_irq is high in the cycle after a reset edge, cycle %0d", cycle));
        end
      end else if (feat_tready !== 1'b1) begin
        fail($sformatf("o_feat_tready is low outside reset at cycle %0d", cycle));
      end
    end
    reset_seen <= 1'b1;
    reset_sampled <= rst_n;
  end

  // Known values on the output handshakes
  always @(posedge clk) begin
    if (rst_n && reset_sampled) begin
      if ($isunknown(
          trig_valid
        ) || $isunknown(
          rec_tvalid
        ) || $isunknown(
          dram_arvalid
        ) || $isunknown(
          csr_bvalid
        ) || $isunknown(
          csr_rvalid
        ) || $isunknown(
          irq
        )) begin
        fail($sformatf("unknown valid or o_irq at cycle %0d", cycle));
      end
      if (trig_valid === 1'b1 && $isunknown(trig)) begin
        fail($sformatf("unknown trigger field at cycle %0d", cycle));
      end
      if (rec_tvalid === 1'b1 && ($isunknown(rec_tdata) || $isunknown(rec_tlast))) begin
        fail($sformatf("unknown record beat at cycle %0d", cycle));
      end
    end
  end

  // The properties also skip the edge that ends a one-cycle reset, because the values sampled
  // at that edge are those from before the reset
  // Record beat held until taken
  property p_record_stable;
    @(posedge clk) disable iff (!rst_n || !reset_sampled) rec_tvalid && !rec_tready |=> rec_tvalid && $stable(
      rec_tdata
    ) && $stable(
      rec_tlast
    );
  endproperty

  // Register responses held until taken
  property p_bvalid_stable;
    @(posedge clk) disable iff (!rst_n || !reset_sampled) csr_bvalid && !csr_bready |=> csr_bvalid && $stable(
      csr_bresp
    );
  endproperty

  property p_rvalid_stable;
    @(posedge clk) disable iff (!rst_n || !reset_sampled) csr_rvalid && !csr_rready |=> csr_rvalid && $stable(
      csr_rdata
    ) && $stable(
      csr_rresp
    );
  endproperty

  // Trigger valid for one cycle per event
  property p_trigger_single;
    @(posedge clk) disable iff (!rst_n || !reset_sampled) trig_valid |=> !trig_valid;
  endproperty

  a_record_stable :
  assert property (p_record_stable)
  else fail("record beat changed under backpressure");
  a_bvalid_stable :
  assert property (p_bvalid_stable)
  else fail("BVALID or BRESP changed before BREADY");
  a_rvalid_stable :
  assert property (p_rvalid_stable)
  else fail("RVALID or read data changed before RREADY");
  a_trigger_single :
  assert property (p_trigger_single)
  else fail("o_trig_valid high for two cycles");

  // -------------------------------------------------------------------------
  // Model RAM backdoor

  int flip_request = 0;
  int flip_engine = 0;
  int flip_bank = 0;
  int flip_lane = 0;
  int flip_memory = 0;
  int flip_address = 0;
  int flip_bit = 0;

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : gen_flip_engine
    for (genvar l = 0; l < NUM_LANES; l++) begin : gen_flip_lane
      for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_flip_bank
        for (genvar k = 0; k < DEPTH; k++) begin : gen_flip_level
          always @(flip_request) begin
            if (flip_engine == e && flip_bank == b && flip_lane == l && flip_memory == k) begin
              u_dut.gen_engine[e].u_engine.gen_lane[l].u_lane.gen_level[k].gen_bank[b].u_ram
                  .backdoor_flip(
                flip_address, flip_bit);
            end
          end
        end
        always @(flip_request) begin
          if (flip_engine == e && flip_bank == b && flip_lane == l && flip_memory == MEMORY_LEAF)
          begin
            u_dut.gen_engine[e].u_engine.gen_lane[l].u_leaf.gen_bank[b].u_ram.backdoor_flip(
              flip_address, flip_bit);
          end
        end
      end
    end
  end

  // Flip one bit of a model word of one bank in one engine
  task automatic backdoor_flip_bank(input int engine, input int bank, input int lane,
                                    input int memory, input int address, input int bit_index);
    flip_engine = engine;
    flip_bank = bank;
    flip_lane = lane;
    flip_memory = memory;
    flip_address = address;
    flip_bit = bit_index;
    flip_request++;
    #1;
  endtask

  // Flip one bit of a bank 0 model word in one engine
  task automatic backdoor_flip(input int engine, input int lane, input int memory,
                               input int address, input int bit_index);
    backdoor_flip_bank(engine, 0, lane, memory, address, bit_index);
  endtask

  // Flip one bit of a bank 0 model word in both engines
  task automatic backdoor_flip_both(input int lane, input int memory, input int address,
                                    input int bit_index);
    for (int e = 0; e < NUM_ENGINES; e++) backdoor_flip(e, lane, memory, address, bit_index);
  endtask


  // -------------------------------------------------------------------------
  // Test inputs

  string test_name;
  string directory;
  int seed = 1;
  longint manifest[string];
  longint max_cycles = 0;
  bit tests_ready = 1'b0;
  bit compare_generator_totals = 1;
  longint last_bvalid = -1;
  longint last_rvalid = -1;
  int loads = 0;

  task automatic read_manifest();
    int file;
    string key;
    longint value;
    file = $fopen({directory, "/manifest.txt"}, "r");
    if (file == 0) $fatal(1, "tb: cannot open %s/manifest.txt", directory);
    while ($fscanf(file, "%s %d", key, value) == 2) manifest[key] = value;
    $fclose(file);
  endtask

  function automatic longint mf(input string key);
    if (!manifest.exists(key)) $fatal(1, "tb: manifest has no %s", key);
    return manifest[key];
  endfunction

  function automatic int segment_first(input int segment);
    return int'(mf($sformatf("segment_%0d_first", segment)));
  endfunction

  function automatic int segment_events(input int segment);
    return int'(mf($sformatf("segment_%0d_events", segment)));
  endfunction

  // -------------------------------------------------------------------------
  // Register access through the header's map

  function automatic logic [CSR_ADDR_W-1:0] reg_address(input string name, input int i = -1,
                                                        input int j = -1);
    int value;
    value = (i < 0) ? oph_reg(name) : oph_reg_at(name, i, (j < 0) ? 0 : j);
    if (value < 0) $fatal(1, "tb: register %s is not in the header table", name);
    return CSR_ADDR_W'(value);
  endfunction

  function automatic logic [31:0] field(input string name);
    int value;
    value = oph_field(name);
    if (value == 0) $fatal(1, "tb: field %s is not in the header table", name);
    return 32'(value);
  endfunction

  function automatic logic [31:0] field_get(input logic [31:0] value, input string name);
    logic [31:0] mask;
    mask = field(name);
    value &= mask;
    while (!mask[0]) begin
      mask >>= 1;
      value >>= 1;
    end
    return value;
  endfunction

  task automatic reg_write(input string name, input logic [31:0] data, input int i = -1,
                           input int j = -1, input longint launch = -1,
                           input logic [1:0] expect_response = RESP_OKAY);
    logic [1:0] response;
    u_host.write(reg_address(name, i, j), data, 4'hF, response, last_bvalid, launch);
    if (response !== expect_response) begin
      fail($sformatf("write of %s[%0d][%0d] answered %0d", name, i, j, response));
    end
  endtask

  task automatic reg_read(input string name, output logic [31:0] data, input int i = -1,
                          input int j = -1);
    logic [1:0] response;
    u_host.read(reg_address(name, i, j), data, response, last_rvalid);
    if (response !== RESP_OKAY) begin
      fail($sformatf("read of %s[%0d][%0d] answered %0d", name, i, j, response));
    end
  endtask

  task automatic reg_expect(input string name, input logic [31:0] value, input int i = -1,
                            input int j = -1, input logic [31:0] mask = '1);
    logic [31:0] data;
    reg_read(name, data, i, j);
    if ((data & mask) !== (value & mask)) begin
      fail($sformatf(
           "%s[%0d][%0d] reads 0x%08h, expected 0x%08h (mask 0x%08h)", name, i, j, data, value, mask
           ));
    end
  endtask

  task automatic counter_read(input int index, output longint value);
    logic [31:0] data;
    reg_read("COUNTER", data, index);
    value = longint'(data);
  endtask

  // Header offsets against the register map of the specification
  task automatic check_register_map();
    int wrong;
    wrong = 0;
    if (reg_address("ID") != 12'h000) wrong++;
    if (reg_address("VERSION") != 12'h004) wrong++;
    if (reg_address("GEOMETRY") != 12'h008) wrong++;
    if (reg_address("LATENCY") != 12'h00C) wrong++;
    if (reg_address("CTRL") != 12'h010) wrong++;
    if (reg_address("STATUS") != 12'h014) wrong++;
    if (reg_address("LOAD_ADDR_LO") != 12'h020) wrong++;
    if (reg_address("LOAD_ADDR_HI") != 12'h024) wrong++;
    if (reg_address("LOAD_CTRL") != 12'h028) wrong++;
    if (reg_address("LOAD_STATUS") != 12'h02C) wrong++;
    if (reg_address("LOAD_CRC") != 12'h030) wrong++;
    if (reg_address("LOAD_CYCLES") != 12'h034) wrong++;
    if (reg_address("IRQ_STATUS") != 12'h040) wrong++;
    if (reg_address("IRQ_ENABLE") != 12'h044) wrong++;
    if (reg_address("UE_STATUS") != 12'h050) wrong++;
    if (reg_address("UE_WHERE") != 12'h054) wrong++;
    if (reg_address("UE_SEQ") != 12'h058) wrong++;
    if (reg_address("COUNT_CLEAR") != 12'h060) wrong++;
    for (int i = 0; i < COUNTERS; i++) begin
      if (reg_address("COUNTER", i) != CSR_ADDR_W'(12'h080 + 4 * i)) wrong++;
    end
    for (int r = 0; r < NUM_REGIONS; r++) begin
      if (reg_address("CLASS_EN", r) != CSR_ADDR_W'(12'h100 + 4 * r)) wrong++;
      if (reg_address("CODE", r) != CSR_ADDR_W'(12'h140 + 4 * r)) wrong++;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (reg_address("THRESH", r, c) != CSR_ADDR_W'('h200 + 32 * r + 4 * c)) wrong++;
      end
    end
    if (field("CTRL.HOLD") != 32'h1) wrong++;
    if (field("STATUS.MODEL_VALID") != 32'h1) wrong++;
    if (field("STATUS.LOAD_BUSY") != 32'h2) wrong++;
    if (field("STATUS.INGEST_CLOSED") != 32'h4) wrong++;
    if (field("LOAD_CTRL.START") != 32'h1) wrong++;
    if (field("LOAD_STATUS.ERR_CODE") != 32'hF) wrong++;
    if (field("LOAD_STATUS.DONE") != 32'h100) wrong++;
    if (field("LOAD_STATUS.ERROR") != 32'h200) wrong++;
    if (field("LOAD_STATUS.START_IGNORED") != 32'h1_0000) wrong++;
    if (field("UE_STATUS.VALID") != 32'h1) wrong++;
    if (field("UE_STATUS.OVERFLOW") != 32'h2) wrong++;
    if (field("UE_STATUS.SYNDROME") != 32'h3F00) wrong++;
    if (field("UE_WHERE.ENGINE") != 32'h1) wrong++;
    if (field("UE_WHERE.LANE") != 32'h1F00) wrong++;
    if (field("UE_WHERE.MEMORY") != 32'h7_0000) wrong++;
    if (field("UE_WHERE.ADDRESS") != 32'h7FF0_0000) wrong++;
    if (field("IRQ.LOAD_DONE") != 32'h1 << 0) wrong++;
    if (field("IRQ.LOAD_ERR") != 32'h1 << 1) wrong++;
    if (field("IRQ.ECC_UE") != 32'h1 << 2) wrong++;
    if (field("IRQ.REC_DROP") != 32'h1 << 3) wrong++;
    if (field("IRQ.OVERRUN") != 32'h1 << 4) wrong++;
    if (field("IRQ.FRAMING") != 32'h1 << 5) wrong++;
    if (field("IRQ.REJECT") != 32'h1 << 6) wrong++;
    if (field("IRQ.ECC_CE") != 32'h1 << 9) wrong++;
    if (field("THRESH.VALUE") != 32'h01FF_FFFF) wrong++;
    if (field("LATENCY.L") != 32'hFF) wrong++;
    if (reg_address("NEXT_SEQ") != 12'h068) wrong++;
    if (reg_address("SWAP_SEQ") != 12'h070) wrong++;
    if (reg_address("SWAP_CTRL") != 12'h074) wrong++;
    if (reg_address("SWAP_STATUS") != 12'h078) wrong++;
    if (reg_address("SWAP_LAST_SEQ") != 12'h07C) wrong++;
    if (field("STATUS.ACTIVE_BANK") != 32'h8) wrong++;
    if (field("STATUS.BANK_VALID") != 32'h30) wrong++;
    if (field("LOAD_CTRL.SHADOW") != 32'h2) wrong++;
    if (field("LOAD_STATUS.BANK") != 32'h1000) wrong++;
    if (field("SWAP_CTRL.ARM") != 32'h1) wrong++;
    if (field("SWAP_CTRL.CANCEL") != 32'h2) wrong++;
    if (field("SWAP_STATUS.ARMED") != 32'h1) wrong++;
    if (field("SWAP_STATUS.DONE") != 32'h2) wrong++;
    if (field("SWAP_STATUS.REFUSED") != 32'h4) wrong++;
    if (field("UE_WHERE.BANK") != 32'h2) wrong++;
    if (field("IRQ.SWAP_DONE") != 32'h1 << 7) wrong++;
    if (field("IRQ.SWAP_ERR") != 32'h1 << 8) wrong++;

    // Error correction, scrub and injection
    if (reg_address("SCRUB_CTRL") != 12'h700) wrong++;
    if (reg_address("SCRUB_STATUS") != 12'h704) wrong++;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (reg_address("SCRUB_POSITION", e) != CSR_ADDR_W'(12'h708 + 4 * e)) wrong++;
      if (reg_address("SCRUB_SWEEPS", e) != CSR_ADDR_W'(12'h710 + 4 * e)) wrong++;
    end
    if (reg_address("ECC_INJECT_WHERE") != 12'h720) wrong++;
    if (reg_address("ECC_INJECT_BITS") != 12'h724) wrong++;
    if (reg_address("ECC_INJECT_CTRL") != 12'h728) wrong++;
    if (reg_address("ECC_INJECT_STATUS") != 12'h72C) wrong++;
    if (reg_address("CE_STATUS") != 12'h740) wrong++;
    if (reg_address("CE_WHERE") != 12'h744) wrong++;
    if (reg_address("CE_SEQ") != 12'h748) wrong++;
    if (reg_address("SCRUB_LOG_STATUS") != 12'h750) wrong++;
    if (reg_address("SCRUB_LOG_WHERE") != 12'h754) wrong++;
    if (field("CE_STATUS.VALID") != 32'h1) wrong++;
    if (field("CE_STATUS.OVERFLOW") != 32'h2) wrong++;
    if (field("CE_STATUS.SYNDROME") != 32'h3F00) wrong++;
    if (field("SCRUB_LOG_STATUS.VALID") != 32'h1) wrong++;
    if (field("SCRUB_LOG_STATUS.OVERFLOW") != 32'h2) wrong++;
    if (field("SCRUB_LOG_STATUS.UE") != 32'h4) wrong++;
    if (field("SCRUB_LOG_STATUS.SYNDROME") != 32'h3F00) wrong++;
    if (field("SCRUB_CTRL.ENABLE") != 32'h1) wrong++;
    if (field("SCRUB_CTRL.INTERVAL") != 32'hFFFF_0000) wrong++;
    if (field("SCRUB_STATUS.BANK_UE") != 32'h3) wrong++;
    if (field("ECC_INJECT_BITS.FIRST") != 32'h1F) wrong++;
    if (field("ECC_INJECT_BITS.SECOND") != 32'h1F00) wrong++;
    if (field("ECC_INJECT_BITS.TWO") != 32'h1_0000) wrong++;
    if (field("ECC_INJECT_CTRL.GO") != 32'h1) wrong++;
    if (field("ECC_INJECT_CTRL.CANCEL") != 32'h2) wrong++;
    if (field("ECC_INJECT_STATUS.STATE") != 32'h7) wrong++;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      if (bank_reg_address("CLASS_EN", 1, r) != CSR_ADDR_W'(12'h500 + 4 * r)) wrong++;
      if (bank_reg_address("CODE", 1, r) != CSR_ADDR_W'(12'h540 + 4 * r)) wrong++;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (bank_reg_address("THRESH", 1, r, c) != CSR_ADDR_W'(32'h600 + 32 * r + 4 * c)) wrong++;
      end
    end

    // Engine fencing and score histograms
    if (reg_address("FENCE_CTRL") != 12'h7C0) wrong++;
    if (reg_address("FENCE_STATUS") != 12'h7C4) wrong++;
    if (reg_address("COPY_STATUS") != 12'h7C8) wrong++;
    if (reg_address("HIST_CTRL") != 12'h800) wrong++;
    if (reg_address("HIST_STATUS") != 12'h804) wrong++;
    if (reg_address("HIST_EVENTS") != 12'h808) wrong++;
    if (reg_address("HIST_PAGE") != 12'h80C) wrong++;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      if (reg_address("HIST_BASE", r) != CSR_ADDR_W'(12'h810 + 4 * r)) wrong++;
      if (reg_address("HIST_SHIFT", r) != CSR_ADDR_W'(12'h820 + 4 * r)) wrong++;
    end
    for (int i = 0; i < 64; i++) begin
      if (reg_address("HIST_BIN", i) != CSR_ADDR_W'(12'h900 + 4 * i)) wrong++;
    end
    if (field("LOAD_STATUS.RB_FAIL") != 32'h30_0000) wrong++;
    if (field("IRQ.FENCE") != 32'h1 << 10) wrong++;
    if (field("IRQ.FENCE_ERR") != 32'h1 << 11) wrong++;
    if (field("FENCE_CTRL.FENCE") != 32'h3) wrong++;
    if (field("FENCE_CTRL.AUTO") != 32'h100) wrong++;
    if (field("FENCE_STATUS.FENCED") != 32'h3) wrong++;
    if (field("FENCE_STATUS.BUSY") != 32'hC) wrong++;
    if (field("FENCE_STATUS.HALF_RATE") != 32'h10) wrong++;
    if (field("FENCE_STATUS.REFUSED") != 32'h100) wrong++;
    if (field("FENCE_STATUS.AUTO_FENCED") != 32'h200) wrong++;
    if (field("FENCE_STATUS.AUTO_ENGINE") != 32'h1000) wrong++;
    if (field("COPY_STATUS.COPY_VALID") != 32'hF) wrong++;
    if (field("COPY_STATUS.BANK_UE") != 32'hF00) wrong++;
    if (field("HIST_CTRL.ENABLE") != 32'h1) wrong++;
    if (field("HIST_CTRL.MODE") != 32'h2) wrong++;
    if (field("HIST_CTRL.BANKS") != 32'h30) wrong++;
    if (field("HIST_CTRL.CLEAR") != 32'h100) wrong++;
    if (field("HIST_STATUS.CLEARING") != 32'h1) wrong++;
    if (field("HIST_STATUS.SATURATED") != 32'h2) wrong++;
    if (field("HIST_PAGE.CLASS") != 32'h7) wrong++;
    if (field("HIST_PAGE.REGION") != 32'h300) wrong++;

    // Trigger limits and the second sensor channel
    for (int r = 0; r < NUM_REGIONS; r++) begin
      if (reg_address("LIMIT_MAP", r) != CSR_ADDR_W'(12'h160 + 4 * r)) wrong++;
      if (bank_reg_address("LIMIT_MAP", 0, r) != CSR_ADDR_W'(12'h160 + 4 * r)) wrong++;
      if (bank_reg_address("LIMIT_MAP", 1, r) != CSR_ADDR_W'(12'h560 + 4 * r)) wrong++;
    end
    if (reg_address("LIMIT_CTRL") != 12'hA00) wrong++;
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      if (reg_address("LIMIT_PERIOD", b) != CSR_ADDR_W'(12'hA20 + 4 * b)) wrong++;
      if (reg_address("LIMIT_BURST", b) != CSR_ADDR_W'(12'hA40 + 4 * b)) wrong++;
      if (reg_address("LIMIT_LEVEL", b) != CSR_ADDR_W'(12'hA60 + 4 * b)) wrong++;
    end
    if (reg_address("CH2_CTRL") != 12'hB00) wrong++;
    if (reg_address("CH2_TOL_X") != 12'hB04) wrong++;
    if (reg_address("CH2_TOL_Y") != 12'hB08) wrong++;
    if (reg_address("CH2_AGE") != 12'hB0C) wrong++;
    if (reg_address("CH2_STATUS") != 12'hB10) wrong++;
    for (int i = COUNTER_LIMIT; i < COUNTERS; i++) begin
      if (reg_address("COUNTER", i) != CSR_ADDR_W'(12'h080 + 4 * i)) wrong++;
    end
    if (field("IRQ.LIMIT") != 32'h1 << 12) wrong++;
    if (field("IRQ.CH2") != 32'h1 << 13) wrong++;
    if (field("LIMIT_MAP.BUCKET") != 32'h7) wrong++;
    if (field("LIMIT_MAP.NONE") != 32'h8) wrong++;
    if (field("LIMIT_CTRL.ENABLE") != 32'hFF) wrong++;
    if (field("LIMIT_PERIOD.VALUE") != 32'hFFFF_FFFF) wrong++;
    if (field("LIMIT_BURST.VALUE") != 32'hFFFF) wrong++;
    if (field("LIMIT_LEVEL.VALUE") != 32'hFFFF) wrong++;
    if (field("CH2_CTRL.ENABLE") != 32'h1) wrong++;
    if (field("CH2_CTRL.BEAT") != 32'h700) wrong++;
    if (field("CH2_TOL_X.VALUE") != 32'hFF_FFFF) wrong++;
    if (field("CH2_TOL_Y.VALUE") != 32'hFF_FFFF) wrong++;
    if (field("CH2_AGE.VALUE") != 32'hFFFF) wrong++;
    if (field("CH2_STATUS.ENTRIES") != 32'h3F) wrong++;

    // Fields named in the clean-up of the register map
    if (field("VERSION.MAJOR") != 32'hFFFF_0000) wrong++;
    if (field("VERSION.MINOR") != 32'hFFFF) wrong++;
    if (field("GEOMETRY.LANES") != 32'hFF) wrong++;
    if (field("GEOMETRY.SLOTS") != 32'hFF00) wrong++;
    if (field("GEOMETRY.DEPTH") != 32'hFF_0000) wrong++;
    if (field("GEOMETRY.CLASSES") != 32'h0F00_0000) wrong++;
    if (field("GEOMETRY.REGIONS") != 32'hF000_0000) wrong++;
    if (field("LOAD_ADDR_HI.ADDRESS") != 32'hFF) wrong++;
    if (field("CLASS_EN.ENABLE") != 32'hFF) wrong++;
    if (wrong != 0) fail($sformatf("%0d register offsets or fields of the header differ", wrong));
    else $display("tb: register header matches the register map");
  endtask

  // -------------------------------------------------------------------------
  // Error correction: injection, logs and flags

  localparam int INJECT_TIMEOUT = 4000;
  localparam int INJECT_SETTLE_CYCLES = 20;
  localparam int INJECT_SHOW_CYCLES = 8;

  // Log register fields of the specification
  localparam logic [31:0] LOG_VALID = 32'h1;
  localparam logic [31:0] LOG_OVERFLOW = 32'h2;
  localparam int LOG_SYNDROME_LSB = 8;

  // Scrub findings and the scrub log are checked to be quiet at the end unless this is cleared
  bit scrub_quiet = 1;

  // Location word of UE_WHERE, CE_WHERE, SCRUB_LOG_WHERE and ECC_INJECT_WHERE
  function automatic logic [31:0] where_value(input int engine, input int bank, input int lane,
                                              input int memory, input int address);
    return 32'(engine & 1) | (32'(bank & 1) << 1) | (32'(lane & 'h1F) << 8)
        | (32'(memory & 7) << 16) | (32'(address & 'h7FF) << 20);
  endfunction

  function automatic string where_text(input logic [31:0] value);
    return $sformatf("engine %0d bank %0d lane %0d memory %0d address %0d", value[0], value[1],
                     value[12:8], value[18:16], value[30:20]);
  endfunction

  task automatic inject_state(output int state);
    logic [31:0] data;
    reg_read("ECC_INJECT_STATUS", data);
    state = int'(data & 32'h7);
  endtask

  // Request an injection and wait until it leaves PENDING, or return at once when wait_end is 0
  task automatic inject_request(input int engine, input int bank, input int lane, input int memory,
                                input int address, input int first, input int second = -1,
                                input bit wait_end = 1, output int state,
                                input longint launch = -1);
    longint waited;
    reg_write("ECC_INJECT_WHERE", where_value(engine, bank, lane, memory, address));
    reg_write("ECC_INJECT_BITS", 32'(first & 'h1F) | (32'((second < 0 ? 0 : second) & 'h1F) << 8)
              | ((second >= 0) ? 32'h1_0000 : 32'h0));
    reg_write("ECC_INJECT_CTRL", field("ECC_INJECT_CTRL.GO"), -1, -1, launch);

    // The register map gives no cycle for STATE to follow a GO, so read it a little later
    wait_cycles(INJECT_SHOW_CYCLES);
    inject_state(state);
    waited = 0;
    while (wait_end && state == INJECT_PENDING && waited < INJECT_TIMEOUT) begin
      wait_cycles(16);
      waited += 16;
      inject_state(state);
    end
    // The word has changed no later than 16 cycles after DONE reads
    if (state == INJECT_DONE) wait_cycles(INJECT_SETTLE_CYCLES);
  endtask

  // Injection that must end in one state
  task automatic inject(input string what, input int engine, input int bank, input int lane,
                        input int memory, input int address, input int first,
                        input int second = -1, input int expect_state = INJECT_DONE);
    int state;
    inject_request(engine, bank, lane, memory, address, first, second, 1, state);
    if (state != expect_state) begin
      fail($sformatf(
           "%s: injection of bits %0d and %0d at %s ended %s, expected %s", what, first, second,
           where_text(where_value(engine, bank, lane, memory, address)), inject_state_name(state),
           inject_state_name(expect_state)));
    end else begin
      $display("tb: %s: injection of bits %0d and %0d at %s %s", what, first, second, where_text(
               where_value(engine, bank, lane, memory, address)), inject_state_name(state));
    end
  endtask

  // Same word in both engines; injecting the same bits again restores it
  task automatic inject_both(input string what, input int bank, input int lane, input int memory,
                             input int address, input int first, input int second = -1);
    for (int e = 0; e < NUM_ENGINES; e++) begin
      inject(what, e, bank, lane, memory, address, first, second);
    end
  endtask

  // Planted word of the manifest by prefix; engine -1 plants both engines
  task automatic inject_word(input string what, input string prefix, input int engine = -2);
    int chosen;
    chosen = (engine == -2) ? int'(mf({prefix, "_engine"})) : engine;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (chosen >= 0 && e != chosen) continue;
      inject(what, e, int'(mf({prefix, "_bank"})), int'(mf({prefix, "_lane"})), int'(mf(
             {prefix, "_memory"})), int'(mf({prefix, "_address"})), int'(mf({prefix, "_first"})),
             int'(mf({prefix, "_second"})));
    end
  endtask

  // Whole log: VALID, OVERFLOW and syndrome, then location and sequence number when VALID
  task automatic log_expect(input string what, input string log, input bit valid,
                            input bit overflow, input logic [31:0] where = '0,
                            input logic [CHECK_BITS-1:0] syndrome = '0, input longint seq = -1);
    logic [31:0] status;
    logic [31:0] want;
    logic [31:0] location;
    logic [31:0] logged_seq;
    want = (valid ? LOG_VALID : 0) | (overflow ? LOG_OVERFLOW : 0)
        | (valid ? 32'(syndrome) << LOG_SYNDROME_LSB : 0);
    reg_read({log, "_STATUS"}, status);
    if (status !== want) begin
      fail($sformatf("%s: %s_STATUS 0x%08h, expected 0x%08h", what, log, status, want));
    end
    if (valid) begin
      reg_read({log, "_WHERE"}, location);
      if (location !== where) begin
        fail($sformatf("%s: %s_WHERE %s, expected %s", what, log, where_text(location), where_text(
                       where)));
      end
      if (seq >= 0) begin
        reg_read({log, "_SEQ"}, logged_seq);
        if (logged_seq !== 32'(seq)) begin
          fail($sformatf("%s: %s_SEQ %0d, expected %0d", what, log, logged_seq, seq));
        end
      end
    end
    $display("tb: %s: %s_STATUS 0x%08h", what, log, status);
  endtask

  task automatic log_clear(input string log);
    reg_write({log, "_STATUS"}, LOG_VALID);
  endtask

  // Clear both walk logs and both ECC causes
  task automatic ecc_clear();
    log_clear("UE");
    log_clear("CE");
    reg_write("IRQ_STATUS", field("IRQ.ECC_UE") | field("IRQ.ECC_CE"));
  endtask

  task automatic bank_ue_expect(input string what, input logic [1:0] value);
    logic [31:0] data;
    reg_read("SCRUB_STATUS", data);
    if (data[1:0] !== value) begin
      fail($sformatf("%s: SCRUB_STATUS.BANK_UE %b, expected %b", what, data[1:0], value));
    end
  endtask

  task automatic cause_expect(input string what, input bit ue, input bit ce);
    logic [31:0] data;
    reg_read("IRQ_STATUS", data);
    if (((data & field("IRQ.ECC_UE")) != 0) !== ue || ((data & field("IRQ.ECC_CE")) != 0) !== ce)
    begin
      fail($sformatf("%s: IRQ_STATUS 0x%08h, expected ECC_UE %0d and ECC_CE %0d", what, data, ue,
                     ce));
    end
  endtask

  // Error flags of the generator's manifest, by event index
  task automatic apply_flags();
    int count;
    count = 0;
    for (int i = 0; i < mf("events"); i++) begin
      string key;
      longint flags;
      key = $sformatf("flag_%0d", i);
      if (!manifest.exists(key)) continue;
      flags = manifest[key];
      u_sb.generator_flags[i] = int'(flags);
      u_sb.errors_planted = 1;
      if (!u_sb.have_model_flags) begin
        if ((flags & FLAG_UNCORRECTABLE) != 0) u_sb.expect_parity(i);
        if ((flags & FLAG_CORRECTED) != 0) u_sb.expect_corrected(i);
      end
      if ((flags & FLAG_MAYBE_CORRECTED) != 0) u_sb.maybe_corrected(i);
      count++;
    end
    if (count > 0) $display("tb: %0d events with expected error flags", count);
  endtask

  // Every event of a range carries its index as sequence number
  task automatic seq_is_index(input string what, input int first, input int count);
    int wrong;
    wrong = 0;
    for (int i = first; i < first + count; i++) begin
      if (u_sb.seq_of(i) != i) wrong++;
    end
    if (wrong != 0) fail($sformatf("%s: %0d events do not carry their index as sequence number",
                                   what, wrong));
  endtask

  // Read a counter and compare it with the count since a base value
  task automatic counter_delta_expect(input string what, input int index, input longint base,
                                      input longint low, input longint high = -1);
    longint value;
    counter_read(index, value);
    if (high < 0) high = low;
    if (value - base < low || value - base > high) begin
      fail($sformatf("%s: counter %0d went from %0d to %0d, expected %0d to %0d more", what, index,
                     base, value, low, high));
    end
  endtask

  // -------------------------------------------------------------------------
  // Common steps

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Reset with the stream stopped; returns in the first cycle after reset
  task automatic apply_reset(input int cycles);
    u_stream.abort_request = 1;
    rst_n <= 1'b0;
    wait_cycles(cycles);
    rst_n <= 1'b1;
    @(posedge clk);
    u_stream.abort_request = 0;
    $display("tb: reset released, cycle %0d", cycle);
  endtask

  task automatic enable_irq(input logic [31:0] causes);
    reg_write("IRQ_ENABLE", causes);
  endtask

  task automatic bringup();
    logic [31:0] data;
    logic [1:0] response;
    longint when;
    logic [31:0] geometry;
    apply_reset(8);
    check_register_map();

    // Identity and reset values
    geometry = 32'(NUM_LANES) | (32'(NUM_SLOTS) << 8) | (32'(DEPTH) << 16)
        | (32'(NUM_CLASSES) << 24) | (32'(NUM_REGIONS) << 28);
    reg_expect("ID", 32'h4F50_4842);
    reg_expect("VERSION", SPEC_VERSION);
    reg_expect("GEOMETRY", geometry);
    reg_expect("LATENCY", 32'(LATENCY), -1, -1, field("LATENCY.L"));
    reg_expect("CTRL", 0);
    reg_expect("STATUS", 0);
    reg_expect("LOAD_STATUS", 0);
    reg_expect("IRQ_STATUS", 0);
    reg_expect("IRQ_ENABLE", 0);
    reg_expect("UE_STATUS", 0);
    reg_expect("UE_WHERE", 0);
    reg_expect("UE_SEQ", 0);
    reg_expect("CE_STATUS", 0);
    reg_expect("CE_WHERE", 0);
    reg_expect("CE_SEQ", 0);
    reg_expect("SCRUB_LOG_STATUS", 0);
    reg_expect("SCRUB_LOG_WHERE", 0);
    reg_expect("SCRUB_CTRL", 0);
    reg_expect("SCRUB_STATUS", 0);
    for (int e = 0; e < NUM_ENGINES; e++) begin
      reg_expect("SCRUB_POSITION", 0, e);
      reg_expect("SCRUB_SWEEPS", 0, e);
    end
    reg_expect("ECC_INJECT_WHERE", 0);
    reg_expect("ECC_INJECT_BITS", 0);
    reg_expect("ECC_INJECT_CTRL", 0);
    reg_expect("ECC_INJECT_STATUS", INJECT_IDLE);
    for (int i = 0; i < COUNTERS; i++) reg_expect("COUNTER", 0, i);
    for (int r = 0; r < NUM_REGIONS; r++) begin
      reg_expect("CLASS_EN", 32'hFF, r);
      reg_expect("CODE", 0, r);
      bank_reg_expect("CLASS_EN", 1, 32'hFF, r);
      bank_reg_expect("CODE", 1, 0, r);
    end
    reg_expect("NEXT_SEQ", 0);
    reg_expect("SWAP_SEQ", 0);
    reg_expect("SWAP_STATUS", 0);
    reg_expect("SWAP_LAST_SEQ", 0);
    reg_expect("FENCE_CTRL", 0);
    reg_expect("FENCE_STATUS", 0);
    reg_expect("COPY_STATUS", 0);
    if (LATENCY > LATENCY_LIMIT) fail($sformatf("LATENCY %0d exceeds %0d", LATENCY, LATENCY_LIMIT));

    // Addresses outside the map and read-only writes
    u_host.read(12'h0FC, data, response, when);
    if (response !== RESP_SLVERR || data !== 0) begin
      fail($sformatf("read of 0x0FC gave 0x%08h response %0d", data, response));
    end
    u_host.read(12'h0E0, data, response, when);
    if (response !== RESP_SLVERR) fail("read of 0x0E0 was not answered with SLVERR");
    u_host.write(12'hFFC, 32'hFFFF_FFFF, 4'hF, response, when);
    if (response !== RESP_SLVERR) fail("write of 0xFFC was not answered with SLVERR");
    reg_write("ID", 32'h1234_5678);
    reg_expect("ID", 32'h4F50_4842);
    reg_expect("LOAD_CTRL", 0);

    // Reserved bits read 0
    reg_write("CTRL", 32'hFFFF_FFFE);
    reg_expect("CTRL", 0);
    reg_write("CLASS_EN", 32'hFFFF_FF00, 1);
    reg_expect("CLASS_EN", 0, 1);
    reg_write("LOAD_ADDR_HI", 32'hFFFF_FF12);
    reg_expect("LOAD_ADDR_HI", 32'h12);
    reg_write("IRQ_ENABLE", ~ALL_CAUSES);
    reg_expect("IRQ_ENABLE", 0);
    reg_write("ECC_INJECT_WHERE", 32'hFFFF_FFFF);
    reg_expect("ECC_INJECT_WHERE", 32'h7FF7_1F03);
    reg_write("ECC_INJECT_BITS", 32'hFFFF_FFFF);
    reg_expect("ECC_INJECT_BITS", 32'h0001_1F1F);
    reg_write("ECC_INJECT_WHERE", 0);
    reg_write("ECC_INJECT_BITS", 0);

    // Byte strobes, and the threshold sign bit written alone
    reg_write("CODE", 32'h1234_5678, 2);
    u_host.write(reg_address("CODE", 2), 32'hAABB_CCDD, 4'b0101, response, when);
    if (response !== RESP_OKAY) fail("strobed write of CODE[2] not answered with OKAY");
    reg_expect("CODE", 32'h12BB_56DD, 2);
    reg_write("THRESH", 32'h00AB_CDEF, 1, 2);
    u_host.write(reg_address("THRESH", 1, 2), 32'hFF12_3456, 4'b1000, response, when);
    reg_expect("THRESH", 32'hFFAB_CDEF, 1, 2);
    u_host.write(reg_address("THRESH", 1, 2), 32'h0000_0012, 4'b0001, response, when);
    reg_expect("THRESH", 32'hFFAB_CD12, 1, 2);

    // Back to the reset values
    reg_write("CLASS_EN", 32'hFF, 1);
    reg_write("CODE", 0, 2);
    reg_write("THRESH", 0, 1, 2);
    reg_write("LOAD_ADDR_HI", 0);
    enable_irq(field("IRQ.LOAD_DONE") | field("IRQ.LOAD_ERR"));
    $display("tb: bring-up done at cycle %0d", cycle);
  endtask

  // Decision registers of one configuration
  task automatic program_config(input int config_index);
    int file;
    int count;
    string path;
    logic [31:0] class_en[NUM_REGIONS];
    logic [31:0] code[NUM_REGIONS];
    longint thresh[NUM_REGIONS][NUM_CLASSES];
    path = $sformatf("%s/config_%0d.txt", directory, config_index);
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "tb: cannot open %s", path);
    count = 0;
    for (int r = 0; r < NUM_REGIONS; r++) count += $fscanf(file, "%h", class_en[r]);
    for (int r = 0; r < NUM_REGIONS; r++) count += $fscanf(file, "%h", code[r]);
    for (int r = 0; r < NUM_REGIONS; r++) begin
      for (int c = 0; c < NUM_CLASSES; c++) count += $fscanf(file, "%d", thresh[r][c]);
    end
    $fclose(file);
    if (count != 2 * NUM_REGIONS + NUM_REGIONS * NUM_CLASSES) $fatal(1, "tb: %s is short", path);
    for (int r = 0; r < NUM_REGIONS; r++) begin
      reg_write("CLASS_EN", class_en[r], r);
      reg_write("CODE", code[r], r);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        reg_write("THRESH", 32'(thresh[r][c]) & field("THRESH.VALUE"), r, c);
      end
    end

    // Read back, thresholds sign-extended
    for (int r = 0; r < NUM_REGIONS; r++) begin
      reg_expect("CLASS_EN", class_en[r], r);
      reg_expect("CODE", code[r], r);
      reg_expect("THRESH", 32'(thresh[r][r]), r, r);
    end
    $display("tb: configuration %0d written", config_index);
  endtask

  // Start a load; a misaligned address is given by offset
  task automatic load_start(input int image, output longint bvalid_cycle, input longint launch = -1,
                            input int offset = 0, input bit closes = 1);
    longint base;
    base = mf($sformatf("image_%0d_base", image));
    u_dram.set_window(base, mf($sformatf("image_%0d_beats", image)) * 16);
    reg_write("LOAD_ADDR_LO", 32'(base + offset));
    reg_write("LOAD_ADDR_HI", 32'((base + offset) >> 32));
    reg_write("LOAD_CTRL", field("LOAD_CTRL.START"), -1, -1, launch);
    bvalid_cycle = last_bvalid;
    if (closes) u_sb.note_load_start(bvalid_cycle);
    loads++;
    $display("tb: load of image %0d started, BVALID at cycle %0d", image, bvalid_cycle);
  endtask

  // Wait for the end of a load and check the registers it leaves
  task automatic load_wait(input int image, input int error_code, output longint irq_cycle,
                           input int model_valid = -1);
    logic [31:0] data;
    longint waited;
    int expect_valid;
    waited = 0;
    while (irq !== 1'b1 && waited < LOAD_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    irq_cycle = cycle;
    if (waited >= LOAD_TIMEOUT) begin
      fail($sformatf("load of image %0d did not end within %0d cycles", image, LOAD_TIMEOUT));
      return;
    end
    // Note the reopen at once, because events are decided 16 cycles after their last beat
    if (error_code == 0) u_sb.note_load_end(irq_cycle);
    if (!u_dram.idle() || dram_arvalid) begin
      fail($sformatf("load of image %0d ended with DRAM reads outstanding", image));
    end
    reg_read("IRQ_STATUS", data);
    if (error_code == 0 && !data[IRQ_LOAD_DONE]) fail("LOAD_DONE cause not set");
    if (error_code != 0 && !data[IRQ_LOAD_ERR]) fail("LOAD_ERR cause not set");
    if (error_code == 0 && data[IRQ_LOAD_ERR]) fail("LOAD_ERR cause set on a good load");
    if (error_code != 0 && data[IRQ_LOAD_DONE]) fail("LOAD_DONE cause set on a failed load");
    reg_write("IRQ_STATUS", field("IRQ.LOAD_DONE") | field("IRQ.LOAD_ERR"));
    reg_read("LOAD_STATUS", data);
    if (field_get(
        data, "LOAD_STATUS.ERR_CODE"
      ) != 32'(error_code) || field_get(
        data, "LOAD_STATUS.DONE"
      ) != 32'(error_code == 0) || field_get(
        data, "LOAD_STATUS.ERROR"
      ) != 32'(error_code != 0)) begin
      fail($sformatf(
           "load of image %0d: LOAD_STATUS 0x%08h, expected error code %0d", image, data, error_code
           ));
    end
    expect_valid = (model_valid >= 0) ? model_valid : int'(error_code == 0);
    reg_read("STATUS", data);
    if (field_get(
        data, "STATUS.MODEL_VALID"
      ) != 32'(expect_valid) || field_get(
        data, "STATUS.LOAD_BUSY"
      ) != 0) begin
      fail($sformatf("after the load of image %0d STATUS is 0x%08h", image, data));
    end
    if (error_code == 0) begin
      reg_expect("LOAD_CRC", 32'(mf($sformatf("image_%0d_crc", image))));
    end
    reg_read("LOAD_CYCLES", data);
    $display("tb: load of image %0d ended with code %0d at cycle %0d, LOAD_CYCLES %0d", image,
             error_code, irq_cycle, data);
  endtask

  task automatic load(input int image, input int error_code = 0);
    longint started;
    longint ended;
    load_start(image, started);
    load_wait(image, error_code, ended);
  endtask

  task automatic hold(input bit value, input longint launch = -1);
    reg_write("CTRL", value ? field("CTRL.HOLD") : 0, -1, -1, launch);
    u_sb.note_hold(value, last_bvalid);
    $display("tb: HOLD %0d from cycle %0d", value, last_bvalid);
  endtask

  // Write latency of the register port with address and data together
  task automatic measure_write_latency(output int latency);
    logic [1:0] response;
    longint when;
    longint launch;
    int seen;
    latency = -1;
    for (int i = 0; i < 3; i++) begin
      launch = cycle + 3;
      u_host.write(reg_address("LOAD_ADDR_LO"), 0, 4'hF, response, when, launch);
      seen = int'(when - launch);
      if (latency >= 0 && seen != latency) fail("register write latency varies");
      latency = seen;
      wait_cycles(4);
    end
    $display("tb: register write BVALID %0d cycles after AWVALID and WVALID", latency);
  endtask

  task automatic wait_index(input int index);
    @(posedge clk);
    while (u_stream.current_index < index && u_stream.busy()) @(posedge clk);
  endtask

  // Wait until nothing is in flight and the record stream is quiet
  task automatic wait_idle();
    longint waited;
    int quiet;
    waited = 0;
    quiet  = 0;
    while (waited < IDLE_TIMEOUT && (u_stream.busy() || !u_sb.idle() || !u_trig.idle()
                                     || quiet < RECORD_QUIET_CYCLES)) begin
      @(posedge clk);
      waited++;
      quiet = rec_tvalid ? 0 : quiet + 1;
    end
    if (waited >= IDLE_TIMEOUT) fail("pipeline did not drain");
  endtask

  // Wait until every event has its outcome and every trigger has left
  task automatic wait_decided();
    longint waited;
    waited = 0;
    while (waited < IDLE_TIMEOUT && (u_stream.busy() || !u_sb.idle() || !u_trig.idle())) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= IDLE_TIMEOUT) fail("events did not drain");
  endtask

  task automatic play(input int segment);
    $display("tb: segment %0d, %0d events from event %0d, cycle %0d", segment, segment_events(
             segment), segment_first(segment), cycle);
    u_stream.play_segment(segment);
  endtask

  // Counters over AXI4-Lite against the scoreboard
  task automatic check_counters();
    longint value[COUNTERS];
    longint rejected;
    longint framing;
    longint ambiguous;
    for (int i = 0; i < COUNTERS; i++) counter_read(i, value[i]);
    rejected  = u_sb.total_rejected;
    framing   = u_sb.total_framing;
    ambiguous = u_sb.total_ambiguous;
    $display("tb: counters accepted %0d overrun %0d rejected %0d framing %0d sent %0d dropped %0d uncorrectable %0d corrected %0d scrub %0d and %0d", value[0], value[1],
             value[2], value[3], value[4], value[5], value[6], value[7], value[8], value[9]);
    $display("tb: expected accepted %0d overrun %0d rejected %0d framing %0d (%0d either) sent %0d dropped %0d uncorrectable %0d corrected %0d (%0d either)",
             u_sb.total_accepted, u_sb.total_overrun, rejected, framing, ambiguous, u_sb.records,
             u_sb.drops, u_sb.total_parity, u_sb.total_corrected, u_sb.total_corrected_maybe);
    if (value[COUNTER_ACCEPTED] != (u_sb.total_accepted & 64'hFFFF_FFFF)) fail("ACCEPTED differs");
    if (value[COUNTER_OVERRUN] != u_sb.total_overrun) fail("OVERRUN differs");
    if (value[COUNTER_REJECTED] < rejected || value[COUNTER_REJECTED] > rejected + ambiguous
        || value[COUNTER_FRAMING] < framing || value[COUNTER_FRAMING] > framing + ambiguous
        || value[COUNTER_REJECTED] + value[COUNTER_FRAMING] != rejected + framing + ambiguous) begin
      fail("REJECTED or FRAMING differs");
    end
    if (value[COUNTER_REC_SENT] != u_sb.records) fail("REC_SENT differs");
    if (value[COUNTER_REC_DROPPED] != u_sb.drops) fail("REC_DROPPED differs");
    if (value[COUNTER_UNCORRECTABLE] != u_sb.total_parity) fail("UNCORRECTABLE differs");
    if (value[COUNTER_CORRECTED] < u_sb.total_corrected
        || value[COUNTER_CORRECTED] > u_sb.total_corrected + u_sb.total_corrected_maybe) begin
      fail("CORRECTED differs");
    end
    if (scrub_quiet && (value[COUNTER_SCRUB_CE] != 0 || value[COUNTER_SCRUB_UE] != 0)) begin
      fail("SCRUB_CE or SCRUB_UE counted with no scrub finding expected");
    end
    if (compare_generator_totals && mf("total_accepted") >= 0) begin
      if (value[COUNTER_ACCEPTED] != mf(
          "total_accepted"
        ) || value[COUNTER_OVERRUN] != mf(
          "total_overrun"
        ) || value[COUNTER_REJECTED] != mf(
          "total_rejected"
        ) || value[COUNTER_FRAMING] != mf(
          "total_framing"
        )) begin
        fail("event counters differ from the generator's totals");
      end
    end
  endtask

  // Logs, causes and BANK_UE stay empty in a test that plants no error
  task automatic ecc_quiet_checks();
    logic [31:0] data;
    if (u_sb.errors_planted) return;
    reg_expect("UE_STATUS", 0);
    reg_expect("CE_STATUS", 0);
    reg_read("IRQ_STATUS", data);
    if ((data & (field("IRQ.ECC_UE") | field("IRQ.ECC_CE"))) != 0) begin
      fail($sformatf("IRQ_STATUS 0x%08h has an ECC cause with no error planted", data));
    end
    if (scrub_quiet) begin
      reg_expect("SCRUB_STATUS", 0);
      reg_expect("SCRUB_LOG_STATUS", 0);
    end
  endtask

  // Checks that every test ends with
  task automatic final_checks();
    int total;
    wait_idle();
    u_sb.settle_drops();
    check_counters();
    ecc_quiet_checks();
    u_trig.print_histogram();
    if (u_trig.triggers > 0) begin
      if (u_trig.bars() != 1 || !u_trig.histogram.exists(LATENCY)) begin
        fail($sformatf("latency histogram has %0d bars", u_trig.bars()));
      end

      // The trigger monitor pairs triggers by the package's latency, which must be L
      if (LATENCY != SPEC_LATENCY) begin
        fail($sformatf("triggers leave %0d cycles after the eighth beat, L is %0d", LATENCY,
                       SPEC_LATENCY));
      end
    end
    $display("tb: %0d triggers, %0d records, %0d dropped, DRAM %0d bursts, max %0d outstanding",
             u_trig.triggers, u_sb.records, u_sb.drops, u_dram.bursts, u_dram.max_outstanding);
    total = errors + u_sb.errors + u_trig.errors + u_dram.errors + u_host.errors
        + u_sink.errors + u_stream.errors;
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", total);
      $fatal(1, "tb: test %s failed", test_name);
    end
  endtask

  // -------------------------------------------------------------------------
  // Tests

  task automatic test_smoke();
    bringup();
    smoke_traffic();
  endtask

  // Configuration 0, image 0 and segment 0 with register traffic alongside, then the end checks
  task automatic smoke_traffic();
    program_config(0);
    load(0);
    fork
      play(0);
      begin
        // Register traffic alongside the events
        logic [31:0] data;
        wait_cycles(1);
        for (int i = 0; i < 40 && u_stream.busy(); i++) begin
          fork
            reg_write("LOAD_ADDR_LO", $urandom & 32'hFFFF_FF00);
            reg_expect("LATENCY", 32'(LATENCY), -1, -1, 32'hFF);
          join
          reg_read("COUNTER", data, COUNTER_ACCEPTED);
          wait_cycles($urandom_range(30));
        end
      end
    join
    final_checks();
  endtask

  // Two stream requests back to back, the second one's first beat in the cycle after the
  // first one's last, with every beat counted at the port
  task automatic test_stream_back_to_back();
    int beats;
    bit played;
    int last;
    int first;
    bringup();
    program_config(0);
    load(0);
    beats  = 0;
    played = 0;
    fork
      begin
        play(0);
        play(1);
        played = 1;
      end
      while (!played) begin
        @(posedge clk);
        beats += int'(feat_tvalid && feat_tready);
      end
    join
    wait_idle();
    $display("tb: %0d beats taken at the port, %0d played", beats, mf("back_to_back_beats"));
    if (beats != mf("back_to_back_beats")) fail("a beat of the stream was lost");
    last  = segment_first(1) - 1;
    first = segment_first(1);
    if (u_sb.first_cycle_of(first) - u_sb.first_cycle_of(last) != EVENT_SLOT_CYCLES) begin
      fail($sformatf("event %0d started %0d cycles after event %0d, expected %0d", first,
                     u_sb.first_cycle_of(first) - u_sb.first_cycle_of(last), last,
                     EVENT_SLOT_CYCLES));
    end
    final_checks();
  endtask

  task automatic test_full_rate();
    bringup();
    program_config(0);
    load(0);
    u_host.max_delay = 0;
    play(0);
    final_checks();
    if (u_sb.total_accepted != longint'(mf("events"))) begin
      fail($sformatf("%0d of %0d events accepted", u_sb.total_accepted, mf("events")));
    end
  endtask

  task automatic test_corners();
    bringup();
    for (int phase = 0; phase < mf("phases"); phase++) begin
      longint started;
      longint ended;
      int variant;
      variant = phase;
      program_config(int'(mf($sformatf("variant_%0d_config", variant))));
      load_start(int'(mf($sformatf("variant_%0d_image", variant))), started);
      u_sb.set_variant(variant, started);
      load_wait(int'(mf($sformatf("variant_%0d_image", variant))), 0, ended);
      play(phase);
      wait_idle();
      $display("tb: phase %0d done, %0d decisions checked", phase, u_sb.accepted_with(variant));
    end
    final_checks();
  endtask

  task automatic test_outcomes();
    logic [31:0] data;
    longint started;
    longint ended;
    bringup();
    program_config(0);

    // No model yet: every event rejected
    play(0);
    wait_idle();
    load(0);

    // Framing and overrun cases
    play(1);
    wait_idle();

    // Hold
    hold(1);
    play(2);
    wait_idle();
    hold(0);
    play(3);
    wait_idle();

    // Events during a load
    fork
      play(4);
      begin
        wait_index(segment_first(4) + 40);
        load_start(0, started);
        load_wait(0, 0, ended);
      end
    join
    wait_idle();
    reg_read("IRQ_STATUS", data);
    if (!data[IRQ_OVERRUN] || !data[IRQ_FRAMING] || !data[IRQ_REJECT]) begin
      fail($sformatf("IRQ_STATUS 0x%08h lacks OVERRUN, FRAMING or REJECT", data));
    end
    if (irq) fail("o_irq high with only disabled causes pending");

    // Interrupt follows an enable change by one cycle
    reg_write("IRQ_ENABLE", field("IRQ.LOAD_DONE") | field("IRQ.LOAD_ERR") | field("IRQ.REJECT"),
              -1, -1, cycle + 2);
    if (irq !== 1'b0) fail($sformatf("o_irq rose in the BVALID cycle %0d", last_bvalid));
    @(posedge clk);
    if (irq !== 1'b1) fail("o_irq did not rise one cycle after the enable");
    reg_write("IRQ_ENABLE", field("IRQ.LOAD_DONE") | field("IRQ.LOAD_ERR"), -1, -1, cycle + 2);
    if (irq !== 1'b1) fail("o_irq fell in the BVALID cycle of the disable");
    @(posedge clk);
    if (irq !== 1'b0) fail("o_irq did not fall one cycle after the disable");
    final_checks();
  endtask

  task automatic test_hold();
    longint started;
    longint ended;
    logic [31:0] data;
    int polls;
    bringup();
    program_config(0);
    load(0);
    fork
      play(0);
      begin
        wait_index(int'(mf("hold_on_event")));
        hold(1);
        wait_index(int'(mf("hold_off_event")));
        hold(0);

        // Recipe change
        wait_index(int'(mf("recipe_event")));
        hold(1);
        load_start(1, started);
        u_sb.set_variant(1, started);
        polls = 0;
        do begin
          reg_read("STATUS", data);
          polls++;
        end while (field_get(
          data, "STATUS.MODEL_VALID"
        ) != 0 && polls < 1000);
        if (polls >= 1000) fail("MODEL_VALID did not drop after the start");
        program_config(1);
        load_wait(1, 0, ended);
        hold(0);
      end
    join
    wait_idle();
    hold_edges();
    live_register_write();
    final_checks();
    if (u_sb.accepted_with(0) == 0 || u_sb.accepted_with(1) == 0) begin
      fail("no events decided on one side of the recipe change");
    end
    $display("tb: %0d events with the old recipe, %0d with the new", u_sb.accepted_with(0),
             u_sb.accepted_with(1));
  endtask

  // Single events with HOLD changing at their first or eighth beat
  task automatic hold_edges();
    int latency;
    longint first;
    int index;
    longint written;
    measure_write_latency(latency);
    for (int segment = 1; segment <= 4; segment++) begin
      index = segment_first(segment);
      if (segment >= 3) hold(1);
      wait_cycles(10);
      first = cycle + 20 + latency;
      fork
        u_stream.play_segment(segment, first);
        case (segment)
          1: hold(1, first + 7 - latency);
          2: hold(1, first + 8 - latency);
          3: hold(0, first - latency);
          default: hold(0, first + 1 - latency);
        endcase
      join
      written = last_bvalid;
      wait_idle();
      if (segment <= 2) hold(0);
      if (u_sb.outcome_of(
          index
        ) != ((segment == 1 || segment == 4) ? OUTCOME_REJECTED : OUTCOME_ACCEPTED)) begin
        fail($sformatf(
             "HOLD edge case %0d: event %0d was %s",
             segment,
             index,
             outcome_name(
               u_sb.outcome_of(index)
             )
             ));
      end
      $display("tb: HOLD edge case %0d: first beat %0d, HOLD write at %0d, event %s", segment,
               first, written, outcome_name(u_sb.outcome_of(index)));
    end
  endtask

  // A class enable written while events are in flight
  task automatic live_register_write();
    int variant;
    variant = int'(mf("variants")) - 1;
    fork
      play(5);
      begin
        logic [31:0] class_en[NUM_REGIONS];
        int file;
        int count;
        file = $fopen(
          $sformatf(
            "%s/config_%0d.txt", directory, mf($sformatf("variant_%0d_config", variant))
          ),
          "r"
        );
        count = $fscanf(file, "%h", class_en[0]);
        $fclose(file);
        wait_index(segment_first(5) + 100);
        reg_write("CLASS_EN", class_en[0], 0);
        u_sb.config_switch(last_bvalid, variant - 1, variant);
        $display("tb: CLASS_EN[0] written at cycle %0d during traffic", last_bvalid);
      end
    join
    wait_idle();
    if (u_sb.accepted_with(variant - 1) == 0 || u_sb.accepted_with(variant) == 0) begin
      fail("no decisions on one side of the register write");
    end
    $display("tb: %0d decisions within 8 cycles of the register write", u_sb.switch_window);
  endtask

  task automatic test_reload();
    longint started;
    longint ended;
    bringup();
    program_config(0);
    load(0);

    // Read data with gaps and a slow address channel for the second load
    u_dram.gap_percent   = 20;
    u_dram.ready_percent = 70;
    fork
      play(0);
      begin
        wait_index(int'(mf("load_event")));
        load_start(1, started);
        u_sb.set_variant(1, started);
        load_wait(1, 0, ended);
      end
    join
    final_checks();
    $display("tb: %0d events on the old model, %0d on the new, %0d rejected", u_sb.accepted_with(0
             ), u_sb.accepted_with(1), u_sb.total_rejected);
    if (u_sb.accepted_with(0) == 0 || u_sb.accepted_with(1) == 0 || u_sb.total_rejected == 0) begin
      fail("reload did not see old, rejected and new events");
    end
  endtask

  task automatic test_load_inflight();
    longint started;
    longint ended;
    longint first;
    longint planned;
    int latency;
    int target;
    int ahead;
    logic [31:0] data;
    bringup();
    program_config(0);
    load(0);
    measure_write_latency(latency);
    ahead  = latency / 8 + 2;
    target = segment_first(0) + 100;
    fork
      begin
        play(0);
        play(1);
      end
      begin
        // Start lands on the eighth beat of one back-to-back event
        while (u_sb.first_cycle_of(target) < 0) @(posedge clk);
        first   = u_sb.first_cycle_of(target);
        planned = first + 8 * ahead + 7;
        load_start(1, started, planned - latency);
        u_sb.set_variant(1, started);
        if (started != planned) begin
          fail($sformatf("start BVALID at cycle %0d, planned %0d", started, planned));
        end
        reg_read("STATUS", data);
        if (field_get(data, "STATUS.LOAD_BUSY") != 1) fail("LOAD_BUSY low right after the start");
        load_wait(1, 0, ended);
      end
    join
    final_checks();
    if (u_sb.outcome_of(target + ahead) != OUTCOME_REJECTED) begin
      fail($sformatf(
           "event with its eighth beat in the start cycle was %s",
           outcome_name(
             u_sb.outcome_of(target + ahead)
           )
           ));
    end
    if (u_sb.outcome_of(target + ahead - 1) != OUTCOME_ACCEPTED) begin
      fail("event with its eighth beat before the start was not decided");
    end
    $display("tb: %0d events decided across the start, %0d after the load", u_sb.accepted_with(0),
             u_sb.accepted_with(1));
  endtask

  task automatic test_load_errors();
    longint started;
    longint ended;
    logic [31:0] data;
    int bursts;
    int good_a;
    int good_b;
    bringup();
    program_config(0);
    good_a = int'(mf("image_good_a"));
    good_b = int'(mf("image_good_b"));
    enable_irq(field("IRQ.LOAD_DONE") | field("IRQ.LOAD_ERR"));
    load(good_a);
    play(0);
    wait_idle();

    // Bad magic
    load(int'(mf("image_bad_magic")), 1);
    play(1);
    wait_idle();
    load(good_a);
    play(2);
    wait_idle();

    // Bad version and geometry
    load(int'(mf("image_bad_version")), 1);
    load(int'(mf("image_bad_lanes")), 2);
    load(int'(mf("image_bad_length")), 2);
    play(3);
    wait_idle();

    // Read error on a middle burst
    u_dram.error_address = mf($sformatf("image_%0d_base", good_a)) + 256 * mf("read_error_burst");
    u_dram.error_beat = int'(mf("read_error_beat"));
    load(good_a, 3);
    u_dram.error_address = -1;
    play(4);
    wait_idle();

    // Good load, then a misaligned start that leaves the model valid
    load(good_a);
    bursts = u_dram.bursts;
    load_start(good_a, started, -1, 16, 0);
    load_wait(good_a, 7, ended, 1);
    if (u_dram.bursts != bursts) fail("misaligned start issued reads");
    play(5);
    wait_idle();

    // CRC
    load(int'(mf("image_bad_crc")), 4);
    play(6);
    wait_idle();

    // Start while busy
    load_start(good_b, started);
    u_sb.set_variant(1, started);
    wait_cycles(100);
    reg_write("LOAD_CTRL", field("LOAD_CTRL.START"));
    reg_read("LOAD_STATUS", data);
    if (field_get(data, "LOAD_STATUS.START_IGNORED") != 1) fail("START_IGNORED not set");
    load_wait(good_b, 0, ended);
    reg_read("LOAD_STATUS", data);
    if (field_get(data, "LOAD_STATUS.START_IGNORED") != 1) fail("START_IGNORED lost at the end");
    reg_write("LOAD_STATUS", field("LOAD_STATUS.START_IGNORED"));
    reg_read("LOAD_STATUS", data);
    if (field_get(data, "LOAD_STATUS.START_IGNORED") != 0) fail("START_IGNORED not cleared");
    play(7);
    wait_idle();
    play(8);
    final_checks();
  endtask

  task automatic test_load_drain();
    longint started;
    longint ended;
    longint bound;
    longint planned;
    int latency;
    int dangling;
    int gapped;
    int aligned;
    bringup();
    program_config(0);
    load(0);
    bound = mf("load_bound");

    // A 5-beat event without TLAST, then a load and no traffic
    play(0);
    dangling = segment_first(1) - 1;
    load_start(1, started);
    u_sb.set_variant(1, started);
    load_wait(1, 0, ended);
    $display("tb: load after a dangling event took %0d cycles", ended - started);
    if (ended - started > bound) fail("load after a dangling event exceeded its bound");
    play(1);
    wait_idle();
    if (u_sb.outcome_of(dangling) != OUTCOME_REJECTED) begin
      fail($sformatf("dangling event was %s", outcome_name(u_sb.outcome_of(dangling))));
    end

    // A long TVALID gap across the start
    gapped = segment_first(2);
    fork
      play(2);
      begin
        while (!(u_stream.current_index == gapped && u_stream.current_beat == 3)) @(posedge clk);
        wait_cycles(20);
        load_start(0, started);
        u_sb.set_variant(0, started);
        load_wait(0, 0, ended);
        $display("tb: load across a TVALID gap took %0d cycles", ended - started);
        if (ended - started > bound) fail("load across a TVALID gap exceeded its bound");
      end
    join
    wait_idle();
    if (u_sb.outcome_of(gapped) != OUTCOME_REJECTED) fail("gapped event was not rejected");

    // A first beat in the cycle of the start
    measure_write_latency(latency);
    aligned = segment_first(3);
    planned = cycle + 20 + latency;
    fork
      u_stream.play_segment(3, planned);
      load_start(1, started, planned - latency);
    join
    u_sb.set_variant(1, started);
    load_wait(1, 0, ended);
    if (started != planned || u_sb.first_cycle_of(aligned) != planned) begin
      fail($sformatf(
           "start at cycle %0d and first beat at %0d, planned %0d",
           started,
           u_sb.first_cycle_of(
             aligned
           ),
           planned
           ));
    end
    if (ended - started > bound) fail("load with a first beat at the start exceeded its bound");
    play(4);
    wait_idle();
    if (u_sb.outcome_of(aligned) != OUTCOME_REJECTED) fail("event starting with the load accepted");
    final_checks();
  endtask

  task automatic test_rec_backpressure();
    longint records;
    longint drops;
    longint decisions;
    longint first_seq;
    bringup();
    program_config(0);
    load(0);
    enable_irq(field("IRQ.LOAD_DONE") | field("IRQ.LOAD_ERR"));

    // Random ready
    u_sink.ready_percent = 40;
    u_sink.set_mode(1);
    play(0);
    wait_cycles(200);
    u_sink.set_mode(0);
    wait_idle();
    $display("tb: random ready: %0d records, %0d dropped so far", u_sb.records,
             u_sb.drops + u_sb.decision_log.size());

    // Long stalls
    u_sink.set_mode(2);
    play(1);
    wait_cycles(1000);
    u_sink.set_mode(0);
    wait_idle();
    u_sb.settle_drops();
    $display("tb: long stalls: %0d records, %0d dropped", u_sb.records, u_sb.drops);

    // Stalled sink from an empty FIFO
    records = u_sb.records;
    drops = u_sb.drops;
    decisions = u_sb.total_accepted;
    first_seq = u_sb.seq_next;
    u_sink.set_mode(3);
    play(2);
    wait_decided();
    wait_cycles(100);
    if (u_sb.records != records) fail("records left while the sink was stalled");
    u_sink.set_mode(0);
    wait_idle();
    u_sb.settle_drops();
    $display("tb: stalled sink: %0d of %0d records kept, %0d dropped", u_sb.records - records,
             u_sb.total_accepted - decisions, u_sb.drops - drops);
    if (u_sb.records - records != longint'(mf(
        "fifo_records"
      )) || u_sb.drops - drops != longint'(mf(
        "fill_events"
      )) - longint'(mf(
        "fifo_records"
      ))) begin
      fail($sformatf(
           "stalled sink kept %0d records, expected %0d", u_sb.records - records, mf("fifo_records")
           ));
    end
    reg_expect("IRQ_STATUS", field("IRQ.REC_DROP"), -1, -1, field("IRQ.REC_DROP"));

    // Random stalls again
    u_sink.ready_percent = 60;
    u_sink.set_mode(1);
    play(3);
    wait_cycles(300);
    u_sink.set_mode(0);
    final_checks();
  endtask

  // Flip one or two stored bits of a word read by one event only, in both engines, restore them
  // once the event has left, and check the log, the cause and the counter of the error kind.
  // second -1 plants a CE, otherwise a UE.
  task automatic planted_case(input string name, input int event_index, input int bank,
                              input int lane, input int memory, input int address,
                              input int first_bit, input int second_bit, input longint count);
    longint seq;
    bit ue;
    ue = (second_bit >= 0);
    while (u_sb.first_cycle_of(event_index) < 0) @(posedge clk);
    for (int e = 0; e < NUM_ENGINES; e++) begin
      backdoor_flip_bank(e, bank, lane, memory, address, first_bit);
      if (ue) backdoor_flip_bank(e, bank, lane, memory, address, second_bit);
    end
    while (u_sb.seq_of(event_index) < 0) @(posedge clk);
    for (int e = 0; e < NUM_ENGINES; e++) begin
      backdoor_flip_bank(e, bank, lane, memory, address, first_bit);
      if (ue) backdoor_flip_bank(e, bank, lane, memory, address, second_bit);
    end
    wait_cycles(4);
    seq = u_sb.seq_of(event_index);
    if (irq !== 1'b1) fail($sformatf("o_irq not raised by the %s error", name));
    log_expect(name, ue ? "UE" : "CE", 1, 0, where_value(int'(seq % 2), bank, lane, memory, address
               ), flip_syndrome(memory, first_bit, second_bit), seq);
    reg_expect("COUNTER", 32'(count), ue ? COUNTER_UNCORRECTABLE : COUNTER_CORRECTED);
    cause_expect(name, ue, !ue);
    $display("tb: %s error of bits %0d and %0d logged for seq %0d", name, first_bit, second_bit,
             seq);
  endtask

  // Single-bit errors of the generator's extra segment: a node data bit and a leaf check bit
  task automatic single_bit_cases(input string prefix, input int bank);
    int node_event;
    int leaf_event;
    if (!manifest.exists({prefix, "_segment"})) begin
      fail("the inputs have no single-bit segment");
      return;
    end
    node_event = int'(mf({prefix, "_node_event"}));
    leaf_event = int'(mf({prefix, "_leaf_event"}));
    u_sb.expect_corrected(node_event);
    u_sb.expect_corrected(leaf_event);
    ecc_clear();
    fork
      play(int'(mf({prefix, "_segment"})));
      begin
        planted_case("single-bit node", node_event, bank, int'(mf({prefix, "_node_lane"})), 6,
                     int'(mf({prefix, "_node_address"})), 9, -1, 1);
        log_clear("CE");
        reg_write("IRQ_STATUS", field("IRQ.ECC_CE"));
        planted_case("single-bit leaf", leaf_event, bank, int'(mf({prefix, "_leaf_lane"})),
                     LEAF_MEMORY, int'(mf({prefix, "_leaf_address"})), LEAF_DATA_BITS + 3, -1, 2);
      end
    join
    wait_idle();
    log_expect("after the single-bit errors", "UE", 0, 0);
    cause_expect("after the single-bit errors", 0, 1);
    ecc_clear();
  endtask

  task automatic test_parity();
    int node_event;
    int leaf_event;
    bringup();
    program_config(0);
    load(0);
    node_event = int'(mf("node_event"));
    leaf_event = int'(mf("leaf_event"));
    u_sb.expect_parity(node_event);
    u_sb.expect_parity(leaf_event);
    enable_irq(field("IRQ.LOAD_DONE") | field("IRQ.LOAD_ERR") | field("IRQ.ECC_UE") | field(
               "IRQ.ECC_CE"));
    fork
      play(0);
      begin
        // Two check bits of a node word, then clear the log and the cause
        planted_case("node", node_event, 0, int'(mf("node_lane")), int'(mf("node_level")), int'(mf(
                     "node_address")), NODE_WORD_BITS - 1, NODE_WORD_BITS - 2, 1);
        reg_write("UE_STATUS", field("UE_STATUS.VALID"));
        reg_write("IRQ_STATUS", field("IRQ.ECC_UE"));
        reg_expect("UE_STATUS", 0);

        // Two check bits of a leaf word
        planted_case("leaf", leaf_event, 0, int'(mf("leaf_lane")), LEAF_MEMORY, int'(mf(
                     "leaf_address")), LEAF_WORD_BITS - 1, LEAF_WORD_BITS - 3, 2);
      end
    join
    wait_idle();
    log_expect("after the double-bit errors", "CE", 0, 0);
    reg_expect("COUNTER", 0, COUNTER_CORRECTED);
    single_bit_cases("ce", 0);
    final_checks();
  endtask

  // Reset, then a transfer on every input port in the first cycle after it
  task automatic reset_with_transfers(input int segment, input int reset_cycles = 0);
    logic [31:0] data;
    logic [1:0] write_response;
    logic [1:0] read_response;
    longint bvalid_cycle;
    longint rvalid_cycle;
    longint first;
    apply_reset((reset_cycles > 0) ? reset_cycles : 4 + $urandom_range(4));
    first = cycle + 1;
    u_sink.set_mode(0);
    fork
      u_stream.play_segment(segment, first);
      u_host.write(reg_address("IRQ_ENABLE"), field("IRQ.LOAD_DONE") | field("IRQ.LOAD_ERR"), 4'hF,
                   write_response, bvalid_cycle, first);
      u_host.read(reg_address("ID"), data, read_response, rvalid_cycle, first);
    join
    if (write_response !== RESP_OKAY || read_response !== RESP_OKAY || data !== 32'h4F50_4842) begin
      fail($sformatf(
           "register access in the first cycle after reset: write %0d, read %0d 0x%08h",
           write_response,
           read_response,
           data
           ));
    end
    if (u_sb.first_cycle_of(segment_first(segment)) != first) begin
      fail("feature beat in the first cycle after reset was not taken");
    end
    reg_expect("IRQ_ENABLE", field("IRQ.LOAD_DONE") | field("IRQ.LOAD_ERR"));
    $display("tb: transfers in the first cycle after reset, cycle %0d", first);
  endtask

  task automatic test_reset_traffic();
    bringup();
    program_config(0);
    load(0);
    compare_generator_totals = 0;
    fork
      play(0);
      begin
        wait_index(int'(mf("reset_event")));
        wait_cycles($urandom_range(7));
        $display("tb: reset during traffic at cycle %0d", cycle);
        u_stream.abort_request = 1;
      end
    join
    reset_with_transfers(1);
    wait_idle();
    reg_expect("STATUS", 0);
    reg_expect("LOAD_STATUS", 0);
    reg_expect("COUNTER", 0, COUNTER_ACCEPTED);
    reg_expect("COUNTER", segment_events(1), COUNTER_REJECTED);
    for (int r = 0; r < NUM_REGIONS; r++) reg_expect("CLASS_EN", 32'hFF, r);
    program_config(0);
    load(0);
    play(2);
    final_checks();
  endtask

  task automatic test_reset_load();
    longint started;
    int bursts;
    bringup();
    program_config(0);
    load(0);
    compare_generator_totals = 0;
    play(0);
    wait_idle();
    load_start(1, started);
    u_sb.set_variant(1, started);
    wait_cycles(int'(mf("reset_after_cycles")));
    $display("tb: reset during a load at cycle %0d, %0d bursts issued", cycle, u_dram.bursts);
    reset_with_transfers(1);
    bursts = u_dram.bursts;
    wait_idle();
    wait_cycles(500);
    if (u_dram.bursts != bursts) fail("reads issued after reset without a start");
    reg_expect("STATUS", 0);
    reg_expect("LOAD_STATUS", 0);
    reg_expect("COUNTER", segment_events(1), COUNTER_REJECTED);
    program_config(0);
    load(1);
    play(2);
    final_checks();
    if (u_sb.accepted_with(1) == 0) fail("no events decided after the load following reset");
  endtask

  // Clear a counter or cause in the cycle hardware sets it, at several offsets
  task automatic race_sweep(input bit interrupt, input int first_segment);
    int latency;
    int offsets;
    int first_offset;
    longint planned;
    longint eighth;
    logic [31:0] data;
    offsets = int'(mf("race_offsets"));
    first_offset = int'(mf("race_first_offset"));
    measure_write_latency(latency);
    for (int i = 0; i < offsets; i++) begin
      int offset;
      bit value;
      offset = first_offset + i;
      if (interrupt) reg_write("IRQ_STATUS", 32'h7F);
      else reg_write("COUNT_CLEAR", ALL_COUNTERS);
      wait_cycles(10);
      planned = cycle + 20 + latency + 8;
      eighth  = planned + 7;
      fork
        u_stream.play_segment(first_segment + i, planned);
        if (interrupt)
          reg_write("IRQ_STATUS", field("IRQ.REJECT"), -1, -1, eighth + offset - latency);
        else reg_write("COUNT_CLEAR", 32'h1 << COUNTER_ACCEPTED, -1, -1, eighth + offset - latency);
      join
      if (last_bvalid != eighth + offset) begin
        fail($sformatf("clear BVALID at cycle %0d, planned %0d", last_bvalid, eighth + offset));
      end
      wait_idle();
      if (interrupt) begin
        reg_read("IRQ_STATUS", data);
        value = data[IRQ_REJECT];
      end else begin
        reg_read("COUNTER", data, COUNTER_ACCEPTED);
        value = (data != 0);
      end
      $display("tb: %s clear %0d cycles after the eighth beat: reads %0d",
               interrupt ? "REJECT cause" : "ACCEPTED counter", offset, value);
      // The update shows from the second cycle after the eighth beat, and a clear in
      // that same cycle keeps it
      if (offset <= 2 && !value) fail($sformatf("clear at offset %0d lost the update", offset));
      if (offset >= 3 && value) fail($sformatf("clear at offset %0d did not clear", offset));
    end
  endtask

  task automatic test_races();
    logic [31:0] data;
    logic [1:0] write_response;
    logic [1:0] read_response;
    longint bvalid_cycle;
    longint rvalid_cycle;
    longint launch;
    int offsets;
    bringup();
    program_config(0);
    load(0);
    offsets = int'(mf("race_offsets"));

    // Counter clear races with accepted events
    race_sweep(0, 0);

    // Interrupt clear races with rejected events
    hold(1);
    race_sweep(1, offsets);
    hold(0);

    // Read and write of one register in the same cycle
    for (int skew = -2; skew <= 2; skew++) begin
      reg_write("THRESH", 32'h0000_1111, 3, 7);
      launch = cycle + 10;
      fork
        u_host.write(reg_address("THRESH", 3, 7), 32'h0000_2222, 4'hF, write_response, bvalid_cycle,
                     launch);
        u_host.read(reg_address("THRESH", 3, 7), data, read_response, rvalid_cycle, launch + skew);
      join
      $display("tb: THRESH read at RVALID cycle %0d, write BVALID cycle %0d: 0x%08h", rvalid_cycle,
               bvalid_cycle, data);
      if (rvalid_cycle <= bvalid_cycle && data != 32'h0000_1111) begin
        fail("read completing with or before the write did not return the old value");
      end
      if (rvalid_cycle > bvalid_cycle + 1 && data != 32'h0000_2222) begin
        fail("read completing after the write did not return the new value");
      end
    end
    program_config(0);

    // Counters cleared with no traffic, then ordinary traffic
    wait_idle();
    reg_write("COUNT_CLEAR", ALL_COUNTERS);
    u_sb.settle_drops();
    u_sb.zero_totals();
    compare_generator_totals = 0;
    play(2 * offsets);
    final_checks();
  endtask

  task automatic test_load_time();
    longint started;
    longint ended;
    logic [31:0] cycles;
    bringup();
    program_config(0);
    u_dram.clear_stats();
    load_start(0, started);
    load_wait(0, 0, ended);
    reg_read("LOAD_CYCLES", cycles);
    $display(
      "tb: full image of %0d beats at %0d lanes loaded in %0d cycles (LOAD_CYCLES %0d), DRAM latency %0d, %0d outstanding at most",
      mf("image_0_beats"), NUM_LANES, ended - started, cycles, u_dram.latency,
      u_dram.max_outstanding);
    if (ended - started > LOAD_TIME_LIMIT || cycles > LOAD_TIME_LIMIT) begin
      fail($sformatf("load took more than %0d cycles", LOAD_TIME_LIMIT));
    end
    play(0);
    final_checks();
  endtask

  // Random holds, loads, sink stalls and register reads under mixed traffic
  task automatic test_stress();
    longint started;
    longint ended;
    logic [31:0] data;
    int image;
    bit held;
    bringup();
    program_config(0);
    load(0);
    image = 0;
    held  = 0;
    for (int segment = 0; segment < mf("segments"); segment++) begin
      fork
        play(segment);
        begin
          wait_cycles(1);
          while (u_stream.busy()) begin
            case ($urandom_range(
              15
            ))
              0, 1: begin
                hold(!held);
                held = !held;
              end
              2: begin
                image = 1 - image;
                load_start(image, started);
                u_sb.set_variant(image, started);
                load_wait(image, 0, ended);
              end
              3, 4, 5: u_sink.set_mode($urandom_range(2));
              default: reg_read("STATUS", data);
            endcase
            wait_cycles($urandom_range(400));
          end
        end
      join
      if (held) begin
        hold(0);
        held = 0;
      end
      u_sink.set_mode(0);
      wait_idle();
      $display("tb: stress segment %0d done, %0d accepted, %0d rejected, %0d either", segment,
               u_sb.total_accepted, u_sb.total_rejected, u_sb.total_ambiguous);
    end
    final_checks();
  endtask


  // -------------------------------------------------------------------------
  // Edge cases of the specification

  // Rising edges of o_irq and the first beat of every record
  longint irq_rise = -1;
  logic irq_before = 1'b0;
  bit record_seen[longint];
  int record_beat_index = 0;

  always @(posedge clk) begin
    if (irq === 1'b1 && !irq_before) irq_rise = cycle;
    irq_before = (irq === 1'b1);
    if (!rst_n) begin
      record_beat_index = 0;
    end else if (rec_tvalid && rec_tready) begin
      if (record_beat_index == 0) record_seen[longint'(rec_tdata[31:0])] = 1;
      record_beat_index = rec_tlast ? 0 : record_beat_index + 1;
    end
  end

  // Load with the pipeline idle and return the cycles from the start's BVALID to o_irq
  task automatic timed_load(input int image, output longint duration);
    longint started;
    longint ended;
    load_start(image, started);
    load_wait(image, 0, ended);
    duration = ended - started;
  endtask

  // Events starting around the end of a load, and a start in the cycle a load ends
  task automatic test_load_edges();
    longint started;
    longint ended;
    longint duration;
    longint again;
    longint planned;
    longint irq_planned;
    longint second;
    int latency;
    int offsets;
    int first_offset;
    int index;
    int outcome;
    bit last_accepted;
    int bursts;
    logic [31:0] data;
    logic [31:0] status;
    bringup();
    program_config(0);
    timed_load(0, duration);
    timed_load(0, again);
    $display("tb: idle load takes %0d cycles from BVALID to o_irq", duration);
    if (again != duration) begin
      fail($sformatf(
           "idle loads took %0d and %0d cycles, the edges cannot be planned", duration, again));
    end
    measure_write_latency(latency);

    // First beat from 11 cycles before o_irq rises to 2 after
    offsets = int'(mf("reopen_offsets"));
    first_offset = int'(mf("reopen_first_offset"));
    last_accepted = 0;
    for (int i = 0; i < offsets; i++) begin
      int offset;
      offset = first_offset + i;
      index  = segment_first(i);
      wait_cycles(10);
      planned = cycle + 20 + latency;
      irq_planned = planned + duration;
      fork
        begin
          load_start(0, started, planned - latency);
          load_wait(0, 0, ended);
        end
        u_stream.play_segment(i, irq_planned + offset);
      join
      wait_idle();
      outcome = u_sb.outcome_of(index);
      $display("tb: first beat %0d cycles from o_irq (cycle %0d, o_irq at %0d): %s", offset,
               u_sb.first_cycle_of(index), ended, outcome_name(outcome));
      if (started != planned || ended != irq_planned) begin
        fail($sformatf(
             "load from cycle %0d ended at %0d, planned %0d to %0d",
             started,
             ended,
             planned,
             irq_planned
             ));
      end

      // The load ends and the ingest opens two cycles before o_irq, and LOAD_DONE shows
      // one cycle after that
      if (offset <= -3 && outcome != OUTCOME_REJECTED) begin
        fail($sformatf(
             "event starting %0d cycles before o_irq, with MODEL_VALID 0, was %s",
             -offset,
             outcome_name(
               outcome
             )
             ));
      end
      if (offset >= -2 && outcome != OUTCOME_ACCEPTED) begin
        fail($sformatf(
             "event starting %0d cycles from o_irq, after the load ended, was %s",
             offset,
             outcome_name(
               outcome
             )
             ));
      end
      if (outcome != OUTCOME_ACCEPTED && outcome != OUTCOME_REJECTED) begin
        fail($sformatf("event %0d has no single outcome", index));
      end
      if (last_accepted && outcome != OUTCOME_ACCEPTED) begin
        fail("an event starting later than an accepted one was rejected");
      end
      if (outcome == OUTCOME_ACCEPTED) last_accepted = 1;
    end

    // Second start with its BVALID from 3 cycles before the end report to 2 after
    offsets = int'(mf("start_offsets"));
    first_offset = int'(mf("start_first_offset"));
    for (int i = 0; i < offsets; i++) begin
      int offset;
      bit accepted;
      offset = first_offset + i;
      wait_cycles(10);
      bursts = u_dram.bursts;
      planned = cycle + 20 + latency;
      irq_planned = planned + duration;
      load_start(0, started, planned - latency);
      reg_write("LOAD_CTRL", field("LOAD_CTRL.START"), -1, -1, irq_planned - 1 + offset - latency);
      second = last_bvalid;
      while (cycle < irq_planned + 20) @(posedge clk);
      if (started != planned || second != irq_planned - 1 + offset || irq_rise != irq_planned) begin
        fail($sformatf(
             "starts at %0d and %0d, o_irq at %0d, planned %0d, %0d and %0d",
             started,
             second,
             irq_rise,
             planned,
             irq_planned - 1 + offset,
             irq_planned
             ));
      end
      u_sb.note_load_end(irq_rise);
      reg_read("STATUS", status);
      reg_read("LOAD_STATUS", data);
      accepted = field_get(status, "STATUS.LOAD_BUSY") == 1;
      $display("tb: start %0d cycles from the end report: %s, STATUS 0x%08h, LOAD_STATUS 0x%08h",
               offset, accepted ? "accepted" : "ignored", status, data);
      if (accepted == (field_get(data, "LOAD_STATUS.START_IGNORED") == 1)) begin
        fail($sformatf(
             "start %0d cycles from the end: LOAD_BUSY %0d and START_IGNORED %0d",
             offset,
             accepted,
             field_get(
               data, "LOAD_STATUS.START_IGNORED"
             )
             ));
      end
      // The load ends one cycle before the end report, and a start from then on is taken
      if (offset >= -1 && !accepted)
        fail($sformatf("start %0d cycles from the end report ignored", offset));
      if (offset < -1 && accepted)
        fail($sformatf("start %0d cycles before the end report accepted", -offset));
      reg_write("IRQ_STATUS", field("IRQ.LOAD_DONE") | field("IRQ.LOAD_ERR"));
      reg_write("LOAD_STATUS", field("LOAD_STATUS.START_IGNORED"));
      if (accepted) begin
        u_sb.note_load_start(second);
        while (irq === 1'b1) @(posedge clk);
        load_wait(0, 0, ended);
        if (u_dram.bursts - bursts != 2 * int'(mf("image_bursts"))) begin
          fail($sformatf("two loads read %0d bursts", u_dram.bursts - bursts));
        end
      end else begin
        wait_cycles(500);
        if (u_dram.bursts - bursts != int'(mf("image_bursts"))) begin
          fail($sformatf("one load and an ignored start read %0d bursts", u_dram.bursts - bursts));
        end
        reg_expect("STATUS", field("STATUS.MODEL_VALID") | bank_valid_bits(2'b01));
      end
    end
    reg_expect("LOAD_STATUS", field("LOAD_STATUS.DONE"));
    load_end_view(duration, latency);
    reject_irq_delay(latency);
    play(int'(mf("reopen_offsets")) + 1);
    final_checks();
  endtask

  // STATUS and IRQ_STATUS read around the end of a load, the read completing at a planned cycle
  task automatic load_end_view(input longint duration, input int write_latency);
    logic [31:0] data;
    logic [1:0] response;
    longint rvalid_cycle;
    longint started;
    longint ended;
    longint planned;
    longint launch;
    int read_latency;
    int valid_from;
    int done_from;
    int idle_from;
    int open_from;
    launch = cycle + 3;
    u_host.read(reg_address("ID"), data, response, rvalid_cycle, launch);
    read_latency = int'(rvalid_cycle - launch);
    valid_from = 99;
    done_from = 99;
    idle_from = 99;
    open_from = 99;
    for (int offset = 3; offset >= -4; offset--) begin
      for (int view = 0; view < 2; view++) begin
        wait_cycles(10);
        planned = cycle + 20 + write_latency;
        load_start(0, started, planned - write_latency);
        u_host.read(reg_address(view != 0 ? "IRQ_STATUS" : "STATUS"), data, response, rvalid_cycle,
                    planned + duration + offset - read_latency);
        load_wait(0, 0, ended);
        if (rvalid_cycle != irq_rise + offset || irq_rise != planned + duration) begin
          fail($sformatf(
               "read completed at %0d and o_irq rose at %0d, planned %0d and %0d",
               rvalid_cycle,
               irq_rise,
               planned + duration + offset,
               planned + duration
               ));
        end
        $display("tb: %s read completing %0d cycles from o_irq: 0x%08h",
                 view != 0 ? "IRQ_STATUS" : "STATUS", offset, data);
        if (view == 0 && field_get(data, "STATUS.MODEL_VALID") != 0) valid_from = offset;
        if (view == 0 && field_get(data, "STATUS.LOAD_BUSY") == 0) idle_from = offset;
        if (view == 0 && field_get(data, "STATUS.INGEST_CLOSED") == 0) open_from = offset;
        if (view == 1 && field_get(data, "IRQ.LOAD_DONE") != 0) done_from = offset;
      end
    end
    $display(
      "tb: reads from o_irq: MODEL_VALID %0d, LOAD_BUSY low %0d, INGEST_CLOSED low %0d, LOAD_DONE %0d",
      valid_from, idle_from, open_from, done_from);
    if (valid_from != done_from - 1 || idle_from != done_from - 1 || open_from != done_from - 1)
    begin
      fail("MODEL_VALID, LOAD_BUSY and INGEST_CLOSED do not change one cycle before LOAD_DONE");
    end
  endtask

  // o_irq rises one cycle after the REJECT cause shows, which is the second cycle after the beat
  task automatic reject_irq_delay(input int write_latency);
    longint first;
    int segment;
    segment = int'(mf("reopen_offsets"));
    hold(1);
    reg_write("IRQ_STATUS", 32'h7F);
    enable_irq(field("IRQ.REJECT"));
    wait_cycles(10);
    first = cycle + 20;
    irq_rise = -1;
    u_stream.play_segment(segment, first);
    wait_cycles(20);
    $display("tb: rejected event from cycle %0d, eighth beat %0d, o_irq rose at %0d", first,
             first + 7, irq_rise);
    if (irq_rise != first + 7 + 3) begin
      fail($sformatf("o_irq rose %0d cycles after the eighth beat, expected 3", irq_rise - first - 7
           ));
    end
    reg_write("IRQ_STATUS", 32'h7F);
    enable_irq(field("IRQ.LOAD_DONE") | field("IRQ.LOAD_ERR"));
    hold(0);
  endtask

  // THRESH written at every phase of the trigger slot under back-to-back traffic
  task automatic test_thresh_race();
    int latency;
    int writes;
    int old_variant;
    int new_variant;
    longint planned;
    longint value;
    bringup();
    program_config(0);
    load(0);
    measure_write_latency(latency);
    writes = int'(mf("race_writes"));
    fork
      play(0);
      begin
        wait_cycles(100);
        for (int k = 0; k < writes; k++) begin
          old_variant = k % 2;
          new_variant = 1 - old_variant;
          planned = ((cycle + 100) & ~longint'(7)) + k % EVENT_SLOT_CYCLES;
          value = new_variant != 0 ? mf("thresh_high") : mf("thresh_low");

          // Triggers from 8 cycles after BVALID use the new value
          u_sb.set_variant(new_variant, planned + EVENT_SLOT_CYCLES - LATENCY);
          u_sb.config_switch(planned, old_variant, new_variant);
          reg_write("THRESH", 32'(value), 0, 0, planned - latency);
          if (last_bvalid != planned) begin
            fail($sformatf("THRESH write BVALID at cycle %0d, planned %0d", last_bvalid, planned));
          end
          wait_cycles(100);
        end
      end
    join
    final_checks();
    $display("tb: %0d decisions within 8 cycles of a THRESH write, %0d low, %0d high",
             u_sb.switch_window, u_sb.accepted_with(0), u_sb.accepted_with(1));
    if (u_sb.switch_window == 0 || u_sb.accepted_with(0) == 0 || u_sb.accepted_with(1) == 0) begin
      fail("THRESH writes did not race any decision");
    end
  endtask

  // Let the stopped sink take a number of beats
  task automatic sink_credit(input int beats);
    int waited;
    u_sink.credit = beats;
    u_sink.set_mode(4);
    waited = 0;
    while (u_sink.credit > 0 && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    if (u_sink.credit > 0)
      fail($sformatf("sink took %0d of %0d beats", beats - u_sink.credit, beats));
    wait_cycles(4);
  endtask

  // Record FIFO filled to its last free beats with single beats taken between records
  task automatic test_rec_fill();
    longint records;
    longint drops;
    int fifo_records;
    bit kept[5];
    bringup();
    program_config(0);
    load(0);
    enable_irq(field("IRQ.LOAD_DONE") | field("IRQ.LOAD_ERR"));
    fifo_records = int'(mf("fifo_records"));
    wait_idle();
    records = u_sb.records;
    drops   = u_sb.drops;
    reg_write("IRQ_STATUS", 32'h7F);
    u_sink.set_mode(3);
    wait_cycles(2);

    // Fill with 42 records: 126 of 128 beats
    play(0);
    wait_decided();
    wait_cycles(40);
    reg_expect("IRQ_STATUS", 0, -1, -1, field("IRQ.REC_DROP"));

    // One beat out leaves room for one record, which fills the FIFO
    sink_credit(1);
    play(1);
    wait_decided();
    wait_cycles(40);

    // Full, then two beats out: no room
    play(2);
    wait_decided();
    wait_cycles(40);
    sink_credit(2);
    play(3);
    wait_decided();
    wait_cycles(40);

    // A third beat out makes room again
    sink_credit(1);
    play(4);
    wait_decided();
    wait_cycles(40);
    u_sink.set_mode(0);
    wait_idle();
    u_sb.settle_drops();
    kept = '{1, 1, 0, 0, 1};
    for (int segment = 1; segment <= 4; segment++) begin
      longint seq;
      seq = u_sb.seq_of(segment_first(segment));
      $display("tb: record of seq %0d %s", seq, record_seen.exists(seq) ? "sent" : "dropped");
      if (seq < 0) fail($sformatf("event of segment %0d was not accepted", segment));
      else if (record_seen.exists(seq) != kept[segment]) begin
        fail($sformatf(
             "record of seq %0d %s, expected %s",
             seq,
             record_seen.exists(
               seq
             ) ? "sent" : "dropped",
             kept[segment] ? "sent" : "dropped"
             ));
      end
    end
    $display("tb: %0d records sent, %0d dropped", u_sb.records - records, u_sb.drops - drops);
    if (u_sb.records - records != fifo_records + 2 || u_sb.drops - drops != 2) begin
      fail($sformatf(
           "%0d records sent and %0d dropped, expected %0d and 2",
           u_sb.records - records,
           u_sb.drops - drops,
           fifo_records + 2
           ));
    end
    reg_expect("IRQ_STATUS", field("IRQ.REC_DROP"), -1, -1, field("IRQ.REC_DROP"));
    play(5);
    final_checks();
  endtask

  // One-cycle resets with the stream running, and during a load
  task automatic test_reset_short();
    longint started;
    int bursts;
    int reset_cycles;
    reset_cycles = 1;
    void'($value$plusargs("RESET_CYCLES=%d", reset_cycles));
    bringup();
    program_config(0);
    load(0);
    compare_generator_totals = 0;
    u_sink.ready_percent = 50;
    u_sink.set_mode(1);
    fork
      play(0);
      begin
        wait_index(int'(mf("reset_event")));
        wait_cycles($urandom_range(7));
        $display("tb: %0d-cycle reset with the stream running, cycle %0d", reset_cycles, cycle);
        rst_n <= 1'b0;
        wait_cycles(reset_cycles);
        rst_n <= 1'b1;
      end
    join
    u_sink.set_mode(0);
    wait_idle();
    reg_expect("STATUS", 0);
    reg_expect("COUNTER", 0, COUNTER_ACCEPTED);
    check_counters();
    reset_with_transfers(1, reset_cycles);
    wait_idle();
    reg_expect("COUNTER", segment_events(1), COUNTER_REJECTED);

    // One-cycle reset during a load
    program_config(0);
    load(0);
    play(2);
    wait_idle();
    load_start(1, started);
    u_sb.set_variant(1, started);
    wait_cycles(int'(mf("reset_after_cycles")));
    $display("tb: %0d-cycle reset during a load at cycle %0d, %0d bursts issued", reset_cycles,
             cycle, u_dram.bursts);
    reset_with_transfers(3, reset_cycles);
    bursts = u_dram.bursts;
    wait_idle();
    wait_cycles(500);
    if (u_dram.bursts != bursts) fail("reads issued after a one-cycle reset without a start");
    reg_expect("STATUS", 0);
    reg_expect("LOAD_STATUS", 0);
    reg_expect("COUNTER", segment_events(3), COUNTER_REJECTED);
    program_config(0);
    load(1);
    play(4);
    final_checks();
    if (u_sb.accepted_with(1) == 0) fail("no events decided after the load following reset");
  endtask

  // Framing corners, then HOLD pulses within single events
  task automatic test_framing_edges();
    int latency;
    longint first;
    longint set_at;
    longint clear_at;
    int index;
    bringup();
    program_config(0);
    load(0);
    play(0);
    wait_idle();
    measure_write_latency(latency);
    for (int segment = 1; segment <= 3; segment++) begin
      index = segment_first(segment);
      if (segment == 3) hold(1);
      set_at = last_bvalid;
      wait_cycles(10);
      first = cycle + 20 + latency;
      fork
        u_stream.play_segment(segment, first);
        begin
          if (segment == 1) hold(1, first + 1 - latency);
          if (segment == 2) hold(1, first + 6 - latency);
          if (segment != 3) set_at = last_bvalid;
          hold(0, (segment == 3) ? first + 7 - latency : (segment == 1) ? first + 5 - latency : -1);
          clear_at = last_bvalid;
        end
      join
      wait_idle();
      $display("tb: HOLD from %0d to %0d, event %0d from cycle %0d: %s", set_at, clear_at, index,
               first, outcome_name(u_sb.outcome_of(index)));
      if (segment == 1 && (set_at != first + 1 || clear_at != first + 5)) begin
        fail("HOLD pulse not inside the event");
      end
      if (segment == 2 && set_at != first + 6) fail("HOLD not set on the seventh beat");
      if (segment == 3 && clear_at != first + 7) fail("HOLD not cleared on the eighth beat");
      if (u_sb.outcome_of(index) != OUTCOME_REJECTED) begin
        fail($sformatf(
             "event %0d with HOLD set during its beats was %s",
             index,
             outcome_name(
               u_sb.outcome_of(index)
             )
             ));
      end
    end
    play(4);
    final_checks();
  endtask

  // Register window: holes, address bits 1:0 and writes that must change nothing
  function automatic bit csr_mapped(input int address);
    int word;
    word = address & ~3;
    return word <= 'h014 || (word >= 'h020 && word <= 'h034) || word == 'h040 || word == 'h044
        || word == 'h050 || word == 'h054 || word == 'h058 || word == 'h060
        || word == 'h068 || (word >= 'h070 && word <= 'h07C)
        || (word >= 'h080 && word <= 'h0DC) || (word >= 'h100 && word <= 'h10C)
        || (word >= 'h140 && word <= 'h14C) || (word >= 'h160 && word <= 'h16C)
        || (word >= 'h200 && word <= 'h27C) || (word >= 'h500 && word <= 'h50C)
        || (word >= 'h540 && word <= 'h54C) || (word >= 'h560 && word <= 'h56C)
        || (word >= 'h600 && word <= 'h67C) || ecc_mapped(word) || fence_mapped(word)
        || hist_mapped(word) || limit_mapped(word) || ch2_mapped(word);
  endfunction

  // Words of the trigger limit registers: the enables, then a word per bucket in each array
  function automatic bit limit_mapped(input int word);
    if (word == int'(reg_address("LIMIT_CTRL"))) return 1;
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      if (word == int'(reg_address("LIMIT_PERIOD", b))) return 1;
      if (word == int'(reg_address("LIMIT_BURST", b))) return 1;
      if (word == int'(reg_address("LIMIT_LEVEL", b))) return 1;
    end
    return 0;
  endfunction

  // Words of the second channel registers
  function automatic bit ch2_mapped(input int word);
    string names[5] = '{"CH2_CTRL", "CH2_TOL_X", "CH2_TOL_Y", "CH2_AGE", "CH2_STATUS"};
    foreach (names[k]) if (word == int'(reg_address(names[k]))) return 1;
    return 0;
  endfunction

  // Words of the fencing registers
  function automatic bit fence_mapped(input int word);
    return word == int'(reg_address("FENCE_CTRL")) || word == int'(reg_address("FENCE_STATUS"))
        || word == int'(reg_address("COPY_STATUS"));
  endfunction

  // Words of the histogram registers: controls, bases, shifts and the 64 bins of the page
  function automatic bit hist_mapped(input int word);
    string names[4] = '{"HIST_CTRL", "HIST_STATUS", "HIST_EVENTS", "HIST_PAGE"};
    foreach (names[k]) if (word == int'(reg_address(names[k]))) return 1;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      if (word == int'(reg_address("HIST_BASE", r))) return 1;
      if (word == int'(reg_address("HIST_SHIFT", r))) return 1;
    end
    return word >= int'(reg_address("HIST_BIN", 0)) && word <= int'(reg_address("HIST_BIN", 63));
  endfunction

  function automatic logic [31:0] csr_idle_value(input int address);
    int word;
    word = address & ~3;
    case (word)
      'h000: return 32'h4F50_4842;
      'h004: return SPEC_VERSION;
      'h800: return HIST_CTRL_RESET;
      'h008:
      return 32'(NUM_LANES) | (32'(NUM_SLOTS) << 8) | (32'(DEPTH) << 16) | (32'(NUM_CLASSES) << 24)
          | (32'(NUM_REGIONS) << 28);
      'h00C: return 32'(SPEC_LATENCY);
      'h044: return field("IRQ.LOAD_DONE") | field("IRQ.LOAD_ERR");
      'hB0C: return 32'h0000_FFFF;
      default: begin
        if (word >= 'h100 && word <= 'h10C || word >= 'h500 && word <= 'h50C) return 32'hFF;
        if (word >= 'h160 && word <= 'h16C || word >= 'h560 && word <= 'h56C) return 32'h7654_3210;
        return 32'h0;
      end
    endcase
  endfunction

  task automatic csr_sweep(input string when);
    logic [31:0] data;
    logic [1:0] response;
    longint at;
    int wrong;
    wrong = 0;
    for (int address = 0; address < 4096; address++) begin
      u_host.read(CSR_ADDR_W'(address), data, response, at);
      if (csr_mapped(address) && (response !== RESP_OKAY || data !== csr_idle_value(address))) begin
        if (wrong < 10) begin
          fail($sformatf(
               "%s: read of 0x%03h gave 0x%08h response %0d, expected 0x%08h",
               when,
               address,
               data,
               response,
               csr_idle_value(
                 address
               )
               ));
        end
        wrong++;
      end
      if (!csr_mapped(address) && (response !== RESP_SLVERR || data !== 0)) begin
        if (wrong < 10) begin
          fail($sformatf(
               "%s: read of hole 0x%03h gave 0x%08h response %0d", when, address, data, response));
        end
        wrong++;
      end
    end
    $display("tb: %s: 4096 byte addresses read, %0d wrong", when, wrong);
  endtask

  // Words of the error-correction registers
  function automatic bit ecc_mapped(input int word);
    string names[11] = '{"SCRUB_CTRL", "SCRUB_STATUS", "ECC_INJECT_WHERE", "ECC_INJECT_BITS",
                         "ECC_INJECT_CTRL", "ECC_INJECT_STATUS", "CE_STATUS", "CE_WHERE", "CE_SEQ",
                         "SCRUB_LOG_STATUS", "SCRUB_LOG_WHERE"};
    foreach (names[k]) if (word == int'(reg_address(names[k]))) return 1;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (word == int'(reg_address("SCRUB_POSITION", e))) return 1;
      if (word == int'(reg_address("SCRUB_SWEEPS", e))) return 1;
    end
    return 0;
  endfunction

  // Registers of version 1.2: read-only and W1C writes, reserved bits, and no aliasing with bank
  // 1's decision registers
  task automatic ecc_register_map();
    logic [1:0] response;
    longint at;
    logic [31:0] data;
    int read_only[11];
    read_only = '{int'(reg_address("SCRUB_STATUS")), int'(reg_address("SCRUB_POSITION", 0)), int'(
                  reg_address("SCRUB_POSITION", 1)), int'(reg_address("SCRUB_SWEEPS", 0)), int'(
                  reg_address("SCRUB_SWEEPS", 1)), int'(reg_address("ECC_INJECT_STATUS")), int'(
                  reg_address("CE_WHERE")), int'(reg_address("CE_SEQ")), int'(reg_address(
                  "SCRUB_LOG_WHERE")), int'(reg_address("CE_STATUS")), int'(reg_address(
                  "SCRUB_LOG_STATUS"))};
    foreach (read_only[k]) begin
      u_host.write(CSR_ADDR_W'(read_only[k]), 32'hFFFF_FFFF, 4'hF, response, at);
      if (response !== RESP_OKAY) begin
        fail($sformatf("write of read-only or W1C 0x%03h answered %0d", read_only[k], response));
      end
    end
    csr_sweep("after writes to the error-correction status registers");
    reg_write("SCRUB_CTRL", 32'hFFFF_FFFE);
    reg_expect("SCRUB_CTRL", 32'hFFFF_0000);
    reg_write("SCRUB_CTRL", 0);
    reg_write("ECC_INJECT_CTRL", 32'hFFFF_FFFC);
    reg_expect("ECC_INJECT_STATUS", INJECT_IDLE);
    reg_expect("ECC_INJECT_CTRL", 0);

    // Bank 1's thresholds and the error registers keep their own values
    for (int c = 0; c < NUM_CLASSES; c++) bank_reg_write("THRESH", 1, 32'h0000_1230 + c, 0, c);
    reg_write("SCRUB_CTRL", 32'h0005_0000);
    reg_write("ECC_INJECT_WHERE", 32'h0013_0000);
    reg_write("ECC_INJECT_BITS", 32'h0000_0304);
    for (int c = 0; c < NUM_CLASSES; c++) bank_reg_expect("THRESH", 1, 32'h0000_1230 + c, 0, c);
    reg_expect("SCRUB_CTRL", 32'h0005_0000);
    reg_expect("ECC_INJECT_WHERE", 32'h0013_0000);
    reg_expect("ECC_INJECT_BITS", 32'h0000_0304);
    for (int c = 0; c < NUM_CLASSES; c++) bank_reg_write("THRESH", 1, 0, 0, c);
    reg_write("SCRUB_CTRL", 0);
    reg_write("ECC_INJECT_WHERE", 0);
    reg_write("ECC_INJECT_BITS", 0);
    csr_sweep("after the bank 1 thresholds and the error registers");
  endtask

  // Registers of versions 1.3 and 1.4: read-only writes, reserved bits, and the histogram
  // window with its holes
  task automatic fence_hist_register_map();
    logic [1:0] response;
    longint at;
    int read_only[$];
    read_only = '{int'(reg_address("FENCE_STATUS")), int'(reg_address("COPY_STATUS")), int'(
                  reg_address("HIST_STATUS")), int'(reg_address("HIST_EVENTS"))};
    for (int i = 0; i < 64; i++) read_only.push_back(int'(reg_address("HIST_BIN", i)));
    foreach (read_only[k]) begin
      u_host.write(CSR_ADDR_W'(read_only[k]), 32'hFFFF_FFFF, 4'hF, response, at);
      if (response !== RESP_OKAY) begin
        fail($sformatf("write of read-only or W1C 0x%03h answered %0d", read_only[k], response));
      end
    end
    for (int address = 'h830; address < 'h900; address += 4) begin
      u_host.write(CSR_ADDR_W'(address + $urandom_range(3)), 32'hFFFF_FFFF, 4'hF, response, at);
      if (response !== RESP_SLVERR) fail($sformatf("write of hole 0x%03h answered %0d", address,
                                                   response));
    end
    csr_sweep("after writes to the fencing and histogram status registers");

    // Reserved bits; AUTO alone requests nothing, since FENCE stays 0
    reg_write("FENCE_CTRL", 32'hFFFF_FFFC);
    reg_expect("FENCE_CTRL", field("FENCE_CTRL.AUTO"));
    reg_expect("FENCE_STATUS", 0);
    reg_write("FENCE_CTRL", 0);
    reg_expect("FENCE_CTRL", 0);
    reg_write("HIST_CTRL", 32'hFFFF_FEFC);
    reg_expect("HIST_CTRL", HIST_CTRL_RESET);
    reg_write("HIST_PAGE", 32'hFFFF_FFFF);
    reg_expect("HIST_PAGE", field("HIST_PAGE.CLASS") | field("HIST_PAGE.REGION"));
    for (int r = 0; r < NUM_REGIONS; r++) begin
      reg_write("HIST_BASE", 32'h0100_0000 | 32'(r), r);
      reg_expect("HIST_BASE", 32'hFF00_0000 | 32'(r), r);
      reg_write("HIST_BASE", 32'hFEFF_FFFF, r);
      reg_expect("HIST_BASE", 32'h00FF_FFFF, r);
      reg_write("HIST_SHIFT", 32'hFFFF_FFFF, r);
      reg_expect("HIST_SHIFT", 24, r);
      reg_write("HIST_SHIFT", 32'hFFFF_FF00 | 32'(20 + r), r);
      reg_expect("HIST_SHIFT", 32'(20 + r), r);
    end

    // Bank 1's thresholds do not alias the new registers
    for (int c = 0; c < NUM_CLASSES; c++) bank_reg_expect("THRESH", 1, 0, 3, c);
    for (int r = 0; r < NUM_REGIONS; r++) begin
      reg_write("HIST_BASE", 0, r);
      reg_write("HIST_SHIFT", 0, r);
    end
    reg_write("HIST_PAGE", 0);
    csr_sweep("after the fencing and histogram registers");
  endtask

  // -------------------------------------------------------------------------
  // Trigger limit and second channel registers

  // Settings at the limiter and the second channel, as the register block drives them
  typedef struct packed {
    limit_maps_t map;
    bucket_mask_t enable;
    limit_period_t [NUM_BUCKETS-1:0] period;
    limit_burst_t [NUM_BUCKETS-1:0] burst;
    logic ch2_enable;
    logic [BEAT_W-1:0] ch2_beat;
    ch2_tolerance_t tol_x;
    ch2_tolerance_t tol_y;
    ch2_age_t age;
  } settings_t;

  settings_t settings;
  settings_t settings_last;
  settings_t settings_at_response;
  settings_t settings_before_response;
  bucket_mask_t period_write_seen = '0;
  longint period_write_cycle = -1;
  int period_writes = 0;
  logic bvalid_last = 1'b0;

  assign settings = {
    u_dut.limit_map,
    u_dut.limit_enable,
    u_dut.limit_period,
    u_dut.limit_burst,
    u_dut.ch2_enable[0],
    u_dut.ch2_beat,
    u_dut.ch2_tol_x,
    u_dut.ch2_tol_y,
    u_dut.ch2_age[0]
  };

  // Take the settings in the first cycle of each write response and in the cycle before it, and
  // every period write pulse
  always @(posedge clk) begin
    if (csr_bvalid && !bvalid_last) begin
      settings_at_response = settings;
      settings_before_response = settings_last;
    end
    if (u_dut.limit_period_write != '0) begin
      period_write_seen = u_dut.limit_period_write;
      period_write_cycle = cycle;
      period_writes++;
    end
    settings_last = settings;
    bvalid_last = csr_bvalid;
  end

  // Write a register and check that the settings change in the cycle in which BVALID rises and
  // in no other, with a period write pulse in that cycle for each LIMIT_PERIOD write with a strobe
  task automatic setting_write(input logic [CSR_ADDR_W-1:0] address, input logic [31:0] data,
                               input logic [3:0] strobe);
    logic [1:0] response;
    longint at;
    settings_t earlier;
    int writes_before;
    int bucket;
    earlier = settings;
    writes_before = period_writes;
    u_host.write(address, data, strobe, response, at);
    wait_cycles(2);
    if (response !== RESP_OKAY) fail($sformatf("write of 0x%03h answered %0d", address, response));
    if (settings_before_response !== earlier || settings_at_response !== settings) begin
      fail($sformatf("write of 0x%03h strobe %b: settings changed outside the cycle of BVALID",
                     address, strobe));
    end
    bucket = -1;
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      if (address == reg_address("LIMIT_PERIOD", b) && strobe != '0) bucket = b;
    end
    if (bucket < 0 && period_writes != writes_before) begin
      fail($sformatf("write of 0x%03h strobe %b pulsed a period write", address, strobe));
    end
    if (bucket >= 0 && (period_writes != writes_before + 1 || period_write_cycle != at
        || period_write_seen !== bucket_mask_t'(1) << bucket)) begin
      fail($sformatf("LIMIT_PERIOD[%0d] write: %0d pulses, %b at cycle %0d, BVALID at %0d",
                     bucket, period_writes - writes_before, period_write_seen, period_write_cycle,
                     at));
    end
  endtask

  // Every byte strobe pattern over a register: the enabled bytes of its writable bits change,
  // and no other bit
  task automatic strobe_walk(input string what, input logic [CSR_ADDR_W-1:0] address,
                             input logic [31:0] writable, input logic [31:0] base);
    logic [31:0] mask;
    logic [31:0] expected;
    logic [31:0] data;
    logic [1:0] response;
    longint at;
    int wrong;
    wrong = 0;
    for (int strobe = 0; strobe < 16; strobe++) begin
      setting_write(address, base, 4'hF);
      setting_write(address, ~base, 4'(strobe));
      for (int k = 0; k < 4; k++) mask[8*k+:8] = {8{strobe[k]}};
      expected = ((base & ~mask) | (~base & mask)) & writable;
      u_host.read(address, data, response, at);
      if (response !== RESP_OKAY || data !== expected) begin
        fail($sformatf("%s after strobe %b reads 0x%08h, expected 0x%08h", what, 4'(strobe), data,
                       expected));
        wrong++;
      end
    end
    $display("tb: %s: 16 strobe patterns, %0d wrong", what, wrong);
  endtask

  // Counter of each count input: the buckets' limits, then the second channel's ends
  int count_input_counters[NUM_BUCKETS+5] = '{
      COUNTER_LIMIT,
      COUNTER_LIMIT + 1,
      COUNTER_LIMIT + 2,
      COUNTER_LIMIT + 3,
      COUNTER_LIMIT + 4,
      COUNTER_LIMIT + 5,
      COUNTER_LIMIT + 6,
      COUNTER_LIMIT + 7,
      COUNTER_CH2_MATCHED,
      COUNTER_CH2_MISSED,
      COUNTER_CH2_DISCARDED,
      COUNTER_CH2_DROPPED,
      COUNTER_CH2_FRAMING
  };

  // Counter inputs of the register block, forced for one planned cycle
  bucket_mask_t pulse_limited = '0;
  logic [4:0] pulse_ch2 = '0;
  ch2_count_t pulse_expired = '0;

  task automatic count_inputs_pulse(input bucket_mask_t limited, input logic [4:0] ch2,
                                    input ch2_count_t expired, input longint at_cycle);
    do @(negedge clk); while (cycle < at_cycle);
    if (cycle != at_cycle) begin
      fail($sformatf("count pulse planned for %0d came at %0d", at_cycle, cycle));
    end
    pulse_limited = limited;
    pulse_ch2 = ch2;
    pulse_expired = expired;
    force u_dut.u_csr.i_count_limited = pulse_limited;
    force u_dut.u_csr.i_count_ch2_matched = pulse_ch2[0];
    force u_dut.u_csr.i_count_ch2_missed = pulse_ch2[1];
    force u_dut.u_csr.i_count_ch2_discarded = pulse_ch2[2];
    force u_dut.u_csr.i_count_ch2_dropped = pulse_ch2[3];
    force u_dut.u_csr.i_count_ch2_framing = pulse_ch2[4];
    force u_dut.u_csr.i_count_ch2_expired = pulse_expired;
    @(negedge clk);
    release u_dut.u_csr.i_count_limited;
    release u_dut.u_csr.i_count_ch2_matched;
    release u_dut.u_csr.i_count_ch2_missed;
    release u_dut.u_csr.i_count_ch2_discarded;
    release u_dut.u_csr.i_count_ch2_dropped;
    release u_dut.u_csr.i_count_ch2_framing;
    release u_dut.u_csr.i_count_ch2_expired;
  endtask

  // A count of the new counters in a planned cycle n, read with its address handshake in cycle
  // n - 1 and in cycle n: the first read returns the old value, the second the new one
  task automatic count_timing(input int index, input bucket_mask_t limited, input logic [4:0] ch2,
                              input ch2_count_t expired, input logic [31:0] old_count,
                              input logic [31:0] new_count);
    logic [31:0] data;
    logic [1:0] response;
    longint at;
    longint planned;
    for (int handshake = -1; handshake <= 0; handshake++) begin
      counter_deposit(index, old_count);
      wait_cycles(4);
      planned = cycle + 20;
      fork
        count_inputs_pulse(limited, ch2, expired, planned);
        u_host.read(reg_address("COUNTER", index), data, response, at, planned + handshake);
      join
      if (response !== RESP_OKAY || data !== ((handshake < 0) ? old_count : new_count)) begin
        fail($sformatf("counter %0d read with its handshake %0d cycles from its count: 0x%08h",
                       index, handshake, data));
      end
    end
  endtask

  // Registers of versions 1.5 and 1.6: reset values, read-only, reserved and byte-enabled bits,
  // the settings at the BVALID cycle, the new counters with their clears, and the new causes
  task automatic limit_ch2_register_map();
    logic [1:0] response;
    longint at;
    logic [31:0] data;
    logic [31:0] expected;
    int read_only[$];
    int wrong;

    // Read-only registers ignore writes
    for (int b = 0; b < NUM_BUCKETS; b++) read_only.push_back(int'(reg_address("LIMIT_LEVEL", b)));
    read_only.push_back(int'(reg_address("CH2_STATUS")));
    foreach (read_only[k]) begin
      setting_write(CSR_ADDR_W'(read_only[k]), 32'hFFFF_FFFF, 4'hF);
    end
    csr_sweep("after writes to the trigger limit and second channel status registers");

    // Reserved bits, and BEAT past the last pair of beats
    setting_write(reg_address("LIMIT_CTRL"), 32'hFFFF_FFFF, 4'hF);
    reg_expect("LIMIT_CTRL", field("LIMIT_CTRL.ENABLE"));
    setting_write(reg_address("LIMIT_CTRL"), 32'hFFFF_FF00, 4'hF);
    reg_expect("LIMIT_CTRL", 0);
    setting_write(reg_address("CH2_CTRL"), 32'hFFFF_FFFF, 4'hF);
    reg_expect("CH2_CTRL", field("CH2_CTRL.ENABLE") | 32'h600);
    setting_write(reg_address("CH2_CTRL"), 32'h0000_0700, 4'b0010);
    reg_expect("CH2_CTRL", field("CH2_CTRL.ENABLE") | 32'h600);
    setting_write(reg_address("CH2_CTRL"), 32'h0000_0500, 4'hF);
    reg_expect("CH2_CTRL", 32'h500);
    if (u_dut.ch2_beat !== 3'd5 || u_dut.ch2_enable !== '0) fail("CH2_CTRL not at the channel");
    setting_write(reg_address("CH2_CTRL"), 0, 4'hF);

    // Byte strobes, each register of the new blocks and a limit map of bank 1
    strobe_walk("LIMIT_CTRL", reg_address("LIMIT_CTRL"), field("LIMIT_CTRL.ENABLE"), 32'h0000_005A);
    strobe_walk("LIMIT_PERIOD[6]", reg_address("LIMIT_PERIOD", 6), field("LIMIT_PERIOD.VALUE"),
                32'h3C5A_A5C3);
    strobe_walk("LIMIT_BURST[1]", reg_address("LIMIT_BURST", 1), field("LIMIT_BURST.VALUE"),
                32'h0000_5AA5);
    strobe_walk("LIMIT_MAP[2] of bank 1", bank_reg_address("LIMIT_MAP", 1, 2), 32'hFFFF_FFFF,
                32'h1234_5678);
    strobe_walk("CH2_CTRL", reg_address("CH2_CTRL"),
                field("CH2_CTRL.ENABLE") | field("CH2_CTRL.BEAT"), 32'h0000_0200);
    strobe_walk("CH2_TOL_X", reg_address("CH2_TOL_X"), field("CH2_TOL_X.VALUE"), 32'h00A5_5A3C);
    strobe_walk("CH2_TOL_Y", reg_address("CH2_TOL_Y"), field("CH2_TOL_Y.VALUE"), 32'h005A_A5C3);
    strobe_walk("CH2_AGE", reg_address("CH2_AGE"), field("CH2_AGE.VALUE"), 32'h0000_A55A);

    // Every array word at its own address, and at the block's ports
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      setting_write(reg_address("LIMIT_PERIOD", b), 32'h8000_0100 + 32'(b), 4'hF);
      setting_write(reg_address("LIMIT_BURST", b), 32'h0000_0200 + 32'(b), 4'hF);
    end
    for (int k = 0; k < NUM_BANKS * NUM_REGIONS; k++) begin
      setting_write(bank_reg_address("LIMIT_MAP", k / NUM_REGIONS, k % NUM_REGIONS),
                    32'h0F1E_2D3C ^ 32'(k * 'h1111_1111), 4'hF);
    end
    wrong = 0;
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      reg_read("LIMIT_PERIOD", data, b);
      if (data !== 32'h8000_0100 + 32'(b) || u_dut.limit_period[b] !== data) wrong++;
      reg_read("LIMIT_BURST", data, b);
      if (data !== 32'h0000_0200 + 32'(b) || 32'(u_dut.limit_burst[b]) !== data) wrong++;
    end
    for (int k = 0; k < NUM_BANKS * NUM_REGIONS; k++) begin
      u_host.read(bank_reg_address("LIMIT_MAP", k / NUM_REGIONS, k % NUM_REGIONS), data, response,
                  at);
      expected = 32'h0F1E_2D3C ^ 32'(k * 'h1111_1111);
      if (data !== expected ||
          32'(u_dut.limit_map[k/NUM_REGIONS][k%NUM_REGIONS]) !== expected) begin
        wrong++;
      end
    end
    if (wrong != 0) fail($sformatf("%0d bucket or limit map words differ", wrong));

    // A period write with no strobe pulses nothing, and a rewrite of the same period pulses
    setting_write(reg_address("LIMIT_PERIOD", 4), 32'hFFFF_FFFF, 4'h0);
    setting_write(reg_address("LIMIT_PERIOD", 4), 32'h8000_0104, 4'hF);
    setting_write(reg_address("LIMIT_PERIOD", 4), 32'h0000_0000, 4'b1000);
    reg_expect("LIMIT_PERIOD", 32'h0000_0104, 4);

    // The causes' enables
    reg_write("IRQ_ENABLE", 32'hFFFF_FFFF);
    reg_expect("IRQ_ENABLE", ALL_CAUSES);
    reg_write("IRQ_ENABLE", field("IRQ.LOAD_DONE") | field("IRQ.LOAD_ERR"));

    // Each new counter at its own address, cleared by its own COUNT_CLEAR bit and byte strobe
    for (int i = COUNTER_LIMIT; i < COUNTERS; i++) counter_deposit(i, 32'h0100_0000 + 32'(i));
    for (int i = COUNTER_LIMIT; i < COUNTERS; i++) reg_expect("COUNTER", 32'h0100_0000 + 32'(i), i);
    u_host.write(reg_address("COUNT_CLEAR"), ALL_COUNTERS, 4'b1011, response, at);
    for (int i = COUNTER_LIMIT; i < COUNTERS; i++) begin
      reg_expect("COUNTER", (i < 16) ? 0 : 32'h0100_0000 + 32'(i), i);
    end
    for (int i = COUNTER_LIMIT; i < COUNTERS; i++) counter_deposit(i, 32'h0100_0000 + 32'(i));
    for (int i = COUNTER_LIMIT; i < COUNTERS; i++) begin
      reg_write("COUNT_CLEAR", 32'h1 << i);
      wrong = 0;
      for (int j = COUNTER_LIMIT; j < COUNTERS; j++) begin
        reg_read("COUNTER", data, j);
        if (data !== ((j <= i) ? 0 : 32'h0100_0000 + 32'(j))) wrong++;
      end
      if (wrong != 0) fail($sformatf("COUNT_CLEAR of counter %0d: %0d counters wrong", i, wrong));
    end

    // Each counter input of the register block counts in its own counter
    for (int k = 0; k < NUM_BUCKETS + 5; k++) begin
      reg_write("COUNT_CLEAR", ALL_COUNTERS);
      if (k < NUM_BUCKETS) count_inputs_pulse(bucket_mask_t'(1) << k, 0, 0, cycle + 4);
      else count_inputs_pulse(0, 5'(1) << (k - NUM_BUCKETS), 0, cycle + 4);
      wait_cycles(4);
      wrong = 0;
      for (int i = COUNTER_LIMIT; i < COUNTERS; i++) begin
        reg_read("COUNTER", data, i);
        if (data !== ((i == count_input_counters[k]) ? 1 : 0)) wrong++;
      end
      if (wrong != 0) fail($sformatf("count input %0d reached %0d counters wrong", k, wrong));
    end
    reg_write("COUNT_CLEAR", ALL_COUNTERS);

    // Every counter input of the new counters at once, with the largest expiry count
    count_inputs_pulse('1, 5'h1F, ch2_count_t'(CH2_ENTRIES), cycle + 4);
    wait_cycles(4);
    for (int i = COUNTER_LIMIT; i < COUNTERS; i++) begin
      reg_expect("COUNTER", (i == COUNTER_CH2_EXPIRED) ? CH2_ENTRIES : 1, i);
    end
    reg_expect("IRQ_STATUS", field("IRQ.LIMIT") | field("IRQ.CH2"), -1, -1,
               field("IRQ.LIMIT") | field("IRQ.CH2"));
    reg_write("IRQ_STATUS", field("IRQ.LIMIT") | field("IRQ.CH2"));
    reg_expect("IRQ_STATUS", 0, -1, -1, field("IRQ.LIMIT") | field("IRQ.CH2"));
    count_inputs_pulse(8'h10, 5'h08, 0, cycle + 4);
    wait_cycles(4);
    reg_expect("IRQ_STATUS", field("IRQ.LIMIT") | field("IRQ.CH2"), -1, -1,
               field("IRQ.LIMIT") | field("IRQ.CH2"));
    count_inputs_pulse(8'h00, 5'h10, 0, cycle + 4);
    reg_write("IRQ_STATUS", field("IRQ.LIMIT") | field("IRQ.CH2"));
    count_inputs_pulse(8'h00, 5'h10, 0, cycle + 4);
    wait_cycles(4);
    reg_expect("IRQ_STATUS", field("IRQ.CH2"), -1, -1, field("IRQ.LIMIT") | field("IRQ.CH2"));
    reg_write("IRQ_STATUS", field("IRQ.CH2"));
    count_timing(COUNTER_LIMIT + 3, 8'h08, 0, 0, 32'h0000_0007, 32'h0000_0008);
    count_timing(COUNTER_CH2_EXPIRED, 0, 0, 6'd32, 32'h0000_0010, 32'h0000_0030);
    count_timing(COUNTER_LIMIT + 7, 8'h80, 0, 0, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
    count_timing(COUNTER_CH2_MATCHED, 0, 5'h01, 0, 32'hFFFF_FFFF, 32'h0000_0000);
    count_timing(COUNTER_CH2_EXPIRED, 0, 0, 6'd32, 32'hFFFF_FFF0, 32'hFFFF_FFFF);
    count_timing(COUNTER_CH2_FRAMING, 0, 5'h10, 0, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
    reg_write("COUNT_CLEAR", ALL_COUNTERS);
    reg_write("IRQ_STATUS", ALL_CAUSES);

    // Back to the reset values
    setting_write(reg_address("LIMIT_CTRL"), 0, 4'hF);
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      setting_write(reg_address("LIMIT_PERIOD", b), 0, 4'hF);
      setting_write(reg_address("LIMIT_BURST", b), 0, 4'hF);
    end
    for (int k = 0; k < NUM_BANKS * NUM_REGIONS; k++) begin
      setting_write(bank_reg_address("LIMIT_MAP", k / NUM_REGIONS, k % NUM_REGIONS), 32'h7654_3210,
                    4'hF);
    end
    setting_write(reg_address("CH2_CTRL"), 0, 4'hF);
    setting_write(reg_address("CH2_TOL_X"), 0, 4'hF);
    setting_write(reg_address("CH2_TOL_Y"), 0, 4'hF);
    setting_write(reg_address("CH2_AGE"), 32'h0000_FFFF, 4'hF);
    csr_sweep("after the trigger limit and second channel registers");
  endtask

  task automatic test_csr_map();
    logic [1:0] response;
    longint at;
    int word;
    bringup();
    csr_sweep("after bring-up");

    // Holes answer SLVERR, read-only and W1C registers ignore the writes
    for (int address = 0; address < 4096; address += 4) begin
      word = address + $urandom_range(3);
      if (address == 'h010 || address == 'h028 || address == 'h020 || address == 'h024
          || address == 'h044 || address == 'h070 || address == 'h074 || address >= 'h100 && csr_mapped(
          address
        )) begin
        continue;
      end
      u_host.write(CSR_ADDR_W'(word), 32'hFFFF_FFFF, 4'hF, response, at);
      if (response !== (csr_mapped(address) ? RESP_OKAY : RESP_SLVERR)) begin
        fail($sformatf("write of 0x%03h answered %0d", word, response));
      end
    end
    csr_sweep("after writes to holes and read-only registers");

    // Byte addresses and empty strobes on writable registers
    u_host.write(12'h147, 32'h1234_5678, 4'hF, response, at);
    reg_expect("CODE", 32'h1234_5678, 1);
    u_host.write(12'h145, 32'hFFFF_FFFF, 4'h0, response, at);
    if (response !== RESP_OKAY) fail("write with no strobes not answered with OKAY");
    reg_expect("CODE", 32'h1234_5678, 1);
    u_host.write(12'h26E, 32'h0100_0000, 4'hF, response, at);
    reg_expect("THRESH", 32'hFF00_0000, 3, 3);
    u_host.write(12'h011, field("CTRL.HOLD"), 4'hF, response, at);
    reg_expect("CTRL", field("CTRL.HOLD"));
    reg_expect("STATUS", field("STATUS.INGEST_CLOSED"), -1, -1, field("STATUS.INGEST_CLOSED"));
    u_host.write(12'h013, 0, 4'hF, response, at);
    reg_expect("CTRL", 0);
    reg_write("CODE", 0, 1);
    reg_write("THRESH", 0, 3, 3);
    ecc_register_map();
    fence_hist_register_map();
    limit_ch2_register_map();
    program_config(0);
    load(0);

    // HOLD with a model loaded
    hold(1);
    reg_expect("STATUS", field("STATUS.MODEL_VALID") | field("STATUS.INGEST_CLOSED"
               ) | bank_valid_bits(2'b01));
    hold(0);
    reg_expect("STATUS", field("STATUS.MODEL_VALID") | bank_valid_bits(2'b01));
    play(0);
    final_checks();
  endtask

  `include "oph_tb_swap_traffic.svh"
  `include "oph_tb_swap_control.svh"
  `include "oph_tb_scrub.svh"

  // -------------------------------------------------------------------------
  // Walk log races and counter limits

  // Increment pulses and walk reports from both engines as the register block takes them
  longint count_pulse[COUNTERS] = '{default: -1};
  int ue_meetings = 0;
  int ce_meetings = 0;

  always @(posedge clk) begin
    if (u_dut.u_csr.i_count_accepted === 1'b1) count_pulse[COUNTER_ACCEPTED] = cycle;
    if (u_dut.u_csr.i_count_overrun === 1'b1) count_pulse[COUNTER_OVERRUN] = cycle;
    if (u_dut.u_csr.i_count_rejected === 1'b1) count_pulse[COUNTER_REJECTED] = cycle;
    if (u_dut.u_csr.i_count_framing === 1'b1) count_pulse[COUNTER_FRAMING] = cycle;
    if (u_dut.u_csr.i_count_rec_sent === 1'b1) count_pulse[COUNTER_REC_SENT] = cycle;
    if (u_dut.u_csr.i_count_rec_dropped === 1'b1) count_pulse[COUNTER_REC_DROPPED] = cycle;
    if (u_dut.u_csr.i_count_uncorrectable === 1'b1) count_pulse[COUNTER_UNCORRECTABLE] = cycle;
    if (u_dut.u_csr.i_count_corrected === 1'b1) count_pulse[COUNTER_CORRECTED] = cycle;
    if (u_dut.u_csr.i_ue_valid === '1) ue_meetings++;
    if (u_dut.u_csr.i_ce_valid === '1) ce_meetings++;
  end

  // Counter backdoor, a value forced between clock edges and released at once
  int deposit_request = 0;
  int deposit_index = 0;
  logic [31:0] deposit_value = '0;

  for (genvar i = 0; i < COUNTERS; i++) begin : gen_deposit
    always @(deposit_request) begin
      if (deposit_index == i) begin
        force u_dut.u_csr.u_counters.gen_counter[i].u_counter.count_r = deposit_value;
        #1;
        release u_dut.u_csr.u_counters.gen_counter[i].u_counter.count_r;
      end
    end
  end

  task automatic counter_deposit(input int index, input logic [31:0] value);
    @(negedge clk);
    deposit_index = index;
    deposit_value = value;
    deposit_request++;
    #2;
  endtask

  function automatic string counter_name(input int index);
    case (index)
      COUNTER_ACCEPTED: return "ACCEPTED";
      COUNTER_OVERRUN: return "OVERRUN";
      COUNTER_REJECTED: return "REJECTED";
      COUNTER_FRAMING: return "FRAMING";
      COUNTER_REC_SENT: return "REC_SENT";
      COUNTER_REC_DROPPED: return "REC_DROPPED";
      COUNTER_UNCORRECTABLE: return "UNCORRECTABLE";
      COUNTER_CORRECTED: return "CORRECTED";
      COUNTER_SCRUB_CE: return "SCRUB_CE";
      default: return "SCRUB_UE";
    endcase
  endfunction

  // ACCEPTED and REC_SENT wrap at the limit, the others saturate
  function automatic bit counter_wraps(input int index);
    return index == COUNTER_ACCEPTED || index == COUNTER_REC_SENT;
  endfunction

  // Errors from both engines in one cycle: engine 0 at slot s + 8 of an even event, engine 1 at
  // slot s of the next event. A second bit makes the error a UE.
  task automatic both_engines_case(input string what, input int target, input int lane[NUM_ENGINES],
                                   input int address[NUM_ENGINES], input int first_bit,
                                   input int second_bit, input int segment);
    longint seq;
    bit ue;
    int meetings;
    ue = (second_bit >= 0);
    meetings = ue ? ue_meetings : ce_meetings;
    fork
      play(segment);
      begin
        while (u_sb.first_cycle_of(target) < 0) @(posedge clk);
        for (int e = 0; e < NUM_ENGINES; e++) begin
          backdoor_flip(e, lane[e], 6, address[e], first_bit);
          if (ue) backdoor_flip(e, lane[e], 6, address[e], second_bit);
        end
        while (u_sb.seq_of(target + 1) < 0) @(posedge clk);
        for (int e = 0; e < NUM_ENGINES; e++) begin
          backdoor_flip(e, lane[e], 6, address[e], first_bit);
          if (ue) backdoor_flip(e, lane[e], 6, address[e], second_bit);
        end
        wait_cycles(4);
      end
    join
    seq = u_sb.seq_of(target);
    meetings = (ue ? ue_meetings : ce_meetings) - meetings;
    $display("tb: %s: events %0d and %0d (seq %0d and %0d), %0d cycles with both engines reporting",
             what, target, target + 1, seq, seq + 1, meetings);

    // Engines take accepted events in turn from engine 0, so an even sequence number is engine 0's
    if (seq[0] != 1'b0) fail($sformatf("%s: event %0d has the odd seq %0d", what, target, seq));
    if (meetings == 0) fail($sformatf("%s: the two engines' reports did not meet in one cycle", what));
    if (irq !== 1'b1) fail($sformatf("%s: o_irq not raised", what));
    log_expect(what, ue ? "UE" : "CE", 1, 1, where_value(0, 0, lane[0], 6, address[0]),
               flip_syndrome(6, first_bit, second_bit), seq);
    log_expect(what, ue ? "CE" : "UE", 0, 0);
    reg_expect("COUNTER", 2, ue ? COUNTER_UNCORRECTABLE : COUNTER_CORRECTED);
    cause_expect(what, ue, !ue);
    ecc_clear();
    log_expect({what, ", cleared"}, ue ? "UE" : "CE", 0, 0);
  endtask

  task automatic test_perr_both();
    int target;
    int lane[NUM_ENGINES];
    int address[NUM_ENGINES];
    bringup();
    program_config(0);
    load(0);
    target = int'(mf("both_event"));
    for (int e = 0; e < NUM_ENGINES; e++) begin
      lane[e] = int'(mf($sformatf("both_%0d_lane", e)));
      address[e] = int'(mf($sformatf("both_%0d_address", e)));
    end
    u_sb.expect_parity(target);
    u_sb.expect_parity(target + 1);
    enable_irq(field("IRQ.LOAD_DONE") | field("IRQ.LOAD_ERR") | field("IRQ.ECC_UE") | field(
               "IRQ.ECC_CE"));
    if (mf("both_level") != 6) fail("both_level is not 6");
    both_engines_case("UEs of both engines", target, lane, address, NODE_WORD_BITS - 1,
                      NODE_WORD_BITS - 2, 0);

    // The same with single-bit errors
    target = int'(mf("ce_both_event"));
    for (int e = 0; e < NUM_ENGINES; e++) begin
      lane[e] = int'(mf($sformatf("ce_both_%0d_lane", e)));
      address[e] = int'(mf($sformatf("ce_both_%0d_address", e)));
    end
    u_sb.expect_corrected(target);
    u_sb.expect_corrected(target + 1);
    both_engines_case("CEs of both engines", target, lane, address, 4, -1, 1);
    final_checks();
  endtask

  // UE_STATUS cleared around the cycle in which a UE is reported, with VALID and OVERFLOW set by
  // an earlier event
  task automatic test_perr_clear_race();
    int latency;
    int offsets;
    int first_offset;
    int primer_lane;
    int primer_level;
    int primer_address[2];
    int race_lane;
    int race_address;
    int index;
    int cause_delay;
    longint planned;
    longint target;
    longint seq;
    logic [31:0] status;
    logic [31:0] where;
    logic [31:0] logged_seq;
    logic [CHECK_BITS-1:0] race_syndrome;
    bringup();
    program_config(0);
    load(0);
    measure_write_latency(latency);
    offsets = int'(mf("clear_offsets"));
    first_offset = int'(mf("clear_first_offset"));
    primer_lane = int'(mf("clear_primer_lane"));
    primer_level = int'(mf("clear_primer_level"));
    for (int a = 0; a < 2; a++) begin
      primer_address[a] = int'(mf($sformatf("clear_primer_address_%0d", a)));
    end
    race_lane = int'(mf("clear_race_lane"));
    race_address = int'(mf("clear_race_address"));
    race_syndrome = flip_syndrome(LEAF_MEMORY, LEAF_WORD_BITS - 1, LEAF_WORD_BITS - 2);

    // Time the race error by o_irq, which rises one cycle after the ECC_UE cause is set
    enable_irq(field("IRQ.LOAD_DONE") | field("IRQ.LOAD_ERR") | field("IRQ.ECC_UE"));
    index = segment_first(0);
    u_sb.expect_parity(index);
    race_flip(race_lane, race_address);
    wait_cycles(10);
    planned  = cycle + 20;
    irq_rise = -1;
    u_stream.play_segment(0, planned);
    wait_decided();
    race_flip(race_lane, race_address);
    cause_delay = int'(irq_rise - 1 - (planned + 7));
    $display("tb: ECC_UE cause set %0d cycles after the eighth beat, o_irq at cycle %0d",
             cause_delay, irq_rise);
    if (irq_rise < 0) begin
      fail("o_irq not raised by the race event's UE");
      cause_delay = 0;
    end
    reg_expect("UE_STATUS", LOG_VALID | (32'(race_syndrome) << LOG_SYNDROME_LSB));
    reg_write("UE_STATUS", LOG_VALID);
    reg_write("IRQ_STATUS", field("IRQ.ECC_UE"));
    enable_irq(field("IRQ.LOAD_DONE") | field("IRQ.LOAD_ERR"));

    for (int i = 0; i < offsets; i++) begin
      int offset;
      offset = first_offset + i;

      // Primer: UEs in two slots leave VALID and OVERFLOW set
      index  = segment_first(1 + 2 * i);
      u_sb.expect_parity(index);
      for (int a = 0; a < 2; a++) begin
        backdoor_flip_both(primer_lane, primer_level, primer_address[a], NODE_WORD_BITS - 1);
        backdoor_flip_both(primer_lane, primer_level, primer_address[a], NODE_WORD_BITS - 2);
      end
      u_stream.play_segment(1 + 2 * i);
      wait_decided();
      for (int a = 0; a < 2; a++) begin
        backdoor_flip_both(primer_lane, primer_level, primer_address[a], NODE_WORD_BITS - 1);
        backdoor_flip_both(primer_lane, primer_level, primer_address[a], NODE_WORD_BITS - 2);
      end
      reg_read("UE_STATUS", status);
      if ((status & (LOG_VALID | LOG_OVERFLOW)) != (LOG_VALID | LOG_OVERFLOW)) begin
        fail($sformatf("primer left UE_STATUS 0x%08h, expected VALID and OVERFLOW", status));
      end

      // Race event, its error reported at eighth beat + cause_delay
      index = segment_first(2 + 2 * i);
      u_sb.expect_parity(index);
      race_flip(race_lane, race_address);
      wait_cycles(10);
      planned = cycle + 20 + latency;
      target  = planned + 7 + cause_delay + offset;
      fork
        u_stream.play_segment(2 + 2 * i, planned);
        reg_write("UE_STATUS", LOG_VALID, -1, -1, target - latency);
      join
      if (last_bvalid != target) begin
        fail($sformatf("UE_STATUS clear BVALID at cycle %0d, planned %0d", last_bvalid, target));
      end
      wait_decided();
      race_flip(race_lane, race_address);
      seq = u_sb.seq_of(index);
      reg_read("UE_STATUS", status);
      reg_read("UE_WHERE", where);
      reg_read("UE_SEQ", logged_seq);
      $display("tb: UE_STATUS clear %0d cycles from the error: UE_STATUS 0x%08h, UE_WHERE 0x%08h, UE_SEQ %0d (race seq %0d)", offset, status, where, logged_seq, seq);

      // A clear before or with the error leaves it captured, a later clear empties the log
      if (offset <= 0) begin
        if (status !== (LOG_VALID | (32'(race_syndrome) << LOG_SYNDROME_LSB))) begin
          fail($sformatf(
               "clear %0d cycles from the error: UE_STATUS 0x%08h, expected VALID only", offset,
               status));
        end
        if (logged_seq !== 32'(seq) || where !== where_value(int'(seq % 2), 0, race_lane,
                                                              LEAF_MEMORY, race_address)) begin
          fail($sformatf("clear %0d cycles from the error: the race error was not captured", offset
               ));
        end
      end else if (status !== 0) begin
        fail($sformatf("clear %0d cycles after the error: UE_STATUS 0x%08h, expected 0", offset,
                       status));
      end
      reg_write("UE_STATUS", LOG_VALID);
    end
    reg_write("IRQ_STATUS", field("IRQ.ECC_UE"));
    play(1 + 2 * offsets);
    wait_idle();

    // The race event again with one bit of its word flipped: the corrected log takes it
    index = segment_first(int'(mf("clear_single_segment")));
    u_sb.expect_corrected(index);
    backdoor_flip_both(race_lane, LEAF_MEMORY, race_address, 3);
    play(int'(mf("clear_single_segment")));
    wait_idle();
    backdoor_flip_both(race_lane, LEAF_MEMORY, race_address, 3);
    seq = u_sb.seq_of(index);
    log_expect("single-bit race word", "CE", 1, 0, where_value(int'(seq % 2), 0, race_lane,
               LEAF_MEMORY, race_address), flip_syndrome(LEAF_MEMORY, 3), seq);
    log_expect("single-bit race word", "UE", 0, 0);
    final_checks();
  endtask

  // Two check bits of the race word, a UE that leaves the data as stored
  task automatic race_flip(input int lane, input int address);
    backdoor_flip_both(lane, LEAF_MEMORY, address, LEAF_WORD_BITS - 1);
    backdoor_flip_both(lane, LEAF_MEMORY, address, LEAF_WORD_BITS - 2);
  endtask

  // Play one case of a counter, its first beat at a planned cycle when given, and wait until its
  // increment has landed. UNCORRECTABLE cases read a root node word with two check bits flipped.
  task automatic limit_case(input int index, input int case_index, input longint first = -1);
    int segment;
    segment = int'(mf($sformatf("limit_%0d_segment", index))) + case_index;
    if (index == COUNTER_UNCORRECTABLE) begin
      u_sb.expect_parity(segment_first(segment));
      backdoor_flip_both(0, 0, 0, NODE_WORD_BITS - 1);
      backdoor_flip_both(0, 0, 0, NODE_WORD_BITS - 2);
    end
    u_stream.play_segment(segment, first);
    wait_decided();
    wait_cycles(40);
    if (index == COUNTER_UNCORRECTABLE) begin
      backdoor_flip_both(0, 0, 0, NODE_WORD_BITS - 1);
      backdoor_flip_both(0, 0, 0, NODE_WORD_BITS - 2);
    end
    if (first >= 0 && u_sb.first_cycle_of(segment_first(segment)) != first) begin
      fail($sformatf(
           "case %0d of %s started at cycle %0d, planned %0d",
           case_index,
           counter_name(
               index
           ),
           u_sb.first_cycle_of(
               segment_first(segment)
           ),
           first
           ));
    end
  endtask

  // Every counter taken to its limit and past it, and cleared at the limit with an increment
  // before, in and after the clear's cycle
  task automatic test_counter_limits();
    int latency;
    longint planned;
    longint reference;
    longint target;
    longint landed[COUNTERS];
    longint clear_delay;
    logic [31:0] data;
    logic [31:0] expected;
    bringup();
    program_config(0);
    load(0);
    measure_write_latency(latency);
    for (int index = 0; index < LEGACY_COUNTERS; index++) begin
      if (index == COUNTER_REJECTED) hold(1);
      if (index == COUNTER_REC_DROPPED) begin
        u_sink.set_mode(3);
        play(int'(mf("limit_fill_segment")));
        wait_decided();
        wait_cycles(40);
      end
      reference = mf($sformatf("limit_%0d_reference", index));

      // Time the increment at the register block
      wait_cycles(10);
      planned = cycle + 20;
      count_pulse[index] = -1;
      limit_case(index, 0, planned);
      landed[index] = count_pulse[index] - (planned + reference);
      if (count_pulse[index] < 0) fail($sformatf("%s never incremented", counter_name(index)));

      // An outcome shows from the second cycle after its beat, and a clear in that cycle keeps it.
      // The other counters take their increments along the same path as ACCEPTED.
      clear_delay = (index <= COUNTER_FRAMING) ? 2 : landed[index] + 2 - landed[COUNTER_ACCEPTED];
      $display(
          "tb: %s increment reaches the register block %0d cycles after its beat, same-cycle clear at beat + %0d",
          counter_name(index), landed[index], clear_delay);

      // Up to the limit and past it
      counter_deposit(index, 32'hFFFF_FFFE);
      reg_expect("COUNTER", 32'hFFFF_FFFE, index);
      for (int step = 1; step <= 3; step++) begin
        limit_case(index, step);
        expected = counter_wraps(index) ? 32'hFFFF_FFFE + 32'(step) : 32'hFFFF_FFFF;
        reg_read("COUNTER", data, index);
        $display("tb: %s after %0d increments from 0xFFFFFFFE: 0x%08h", counter_name(index), step,
                 data);
        if (data !== expected) begin
          fail($sformatf(
               "%s after %0d increments from 0xFFFFFFFE reads 0x%08h, expected 0x%08h",
               counter_name(
                   index
               ),
               step,
               data,
               expected
               ));
        end
      end

      // Clear at the limit
      counter_deposit(index, 32'hFFFF_FFFF);
      reg_write("COUNT_CLEAR", 32'h1 << index);
      reg_expect("COUNTER", 0, index);

      // Clear at the limit, one cycle before, in and after the increment's cycle
      for (int offset = -1; offset <= 1; offset++) begin
        counter_deposit(index, 32'hFFFF_FFFF);
        wait_cycles(10);
        planned = cycle + 20 + latency;
        target  = planned + reference + clear_delay + offset;
        fork
          limit_case(index, 5 + offset, planned);
          reg_write("COUNT_CLEAR", 32'h1 << index, -1, -1, target - latency);
        join
        if (last_bvalid != target) begin
          fail($sformatf("COUNT_CLEAR BVALID at cycle %0d, planned %0d", last_bvalid, target));
        end
        expected = (offset <= 0) ? 32'd1 : 32'd0;
        reg_read("COUNTER", data, index);
        $display("tb: %s at the limit cleared %0d cycles from its increment: 0x%08h", counter_name(
                 index), offset, data);
        if (data !== expected) begin
          fail($sformatf(
               "%s cleared %0d cycles from an increment at the limit reads 0x%08h, expected 0x%08h",
               counter_name(
                   index
               ),
               offset,
               data,
               expected
               ));
        end
      end

      if (index == COUNTER_REJECTED) hold(0);
      if (index == COUNTER_REC_DROPPED) begin
        u_sink.set_mode(0);
        wait_idle();
        u_sb.settle_drops();
      end
    end

    // Ordinary traffic from cleared counters
    wait_idle();
    u_sb.settle_drops();
    reg_write("COUNT_CLEAR", ALL_COUNTERS);
    u_sb.zero_totals();
    compare_generator_totals = 0;
    play(int'(mf("limit_tail_segment")));
    final_checks();
  endtask

  `include "oph_tb_ecc.svh"
  `include "oph_tb_fence.svh"
  `include "oph_tb_hist.svh"
  `include "oph_tb_random.svh"
  `include "oph_tb_limit.svh"
  `include "oph_tb_ch2.svh"
  `include "oph_tb_start.svh"
  `include "oph_tb_reset_short.svh"

  // -------------------------------------------------------------------------
  // Main

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("DIR=%s", directory)) directory = {"build/test/top/", test_name, "_1"};
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    $display("tb: test %s seed %0d lanes %0d inputs %s", test_name, seed, NUM_LANES, directory);
    read_manifest();
    if (mf("lanes") != NUM_LANES) begin
      $fatal(1, "tb: inputs are for %0d lanes, the testbench has %0d", mf("lanes"), NUM_LANES);
    end
    max_cycles = 200000 + 24 * mf("events") + 60000 * mf("images") + 40000 * mf("segments");
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));

    // DRAM images and expected decisions
    for (int k = 0; k < mf("images"); k++) begin
      u_dram.load_hex($sformatf("%s/image_%0d.hex", directory, k), mf($sformatf("image_%0d_base", k)
                      ), int'(mf($sformatf("image_%0d_beats", k))));
    end
    // A fencing script gives every event its engine and outcome from the model's ingest
    if (manifest.exists("fence_script")) begin
      u_sb.engines_alternate = 0;
      u_sb.model_outcomes = 1;
    end
    u_sb.load_expected(directory, int'(mf("variants")), int'(mf("events")));
    apply_flags();
    u_stream.open_file({directory, "/events.txt"});

    // Start the test groups
    tests_ready = 1'b1;
  end

  // Test groups, one process each
  // A simulator may compile every task into each process that calls it, and one process that
  // can call every test then makes one function too large to compile in good time. Each group
  // seeds its random numbers as the main process does, so a test draws the same numbers in its
  // group's process.
  localparam int TEST_GROUPS = 13;
  int groups_declined = 0;

  // End the run with the group that holds the test, or fail once no group holds it
  task automatic group_done(input bit found);
    if (found) $finish;
    groups_declined++;
    if (groups_declined == TEST_GROUPS) $fatal(1, "tb: unknown test %s", test_name);
  endtask

  // Stream, decisions and reloads
  task automatic run_stream_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "smoke": test_smoke();
      "full_rate": test_full_rate();
      "full_rate_ci": test_full_rate();
      "corners": test_corners();
      "outcomes": test_outcomes();
      "hold": test_hold();
      "reload": test_reload();
      "corners_1", "corners_5": test_corners();
      "reload_1", "reload_5": test_reload();
      "smoke_17": test_smoke();
      "stream_back_to_back": test_stream_back_to_back();
      default: found = 1'b0;
    endcase
  endtask

  // Loads and records
  task automatic run_load_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "load_inflight": test_load_inflight();
      "load_errors": test_load_errors();
      "load_drain": test_load_drain();
      "rec_backpressure": test_rec_backpressure();
      "load_time": test_load_time();
      "stress": test_stress();
      "load_edges": test_load_edges();
      "thresh_race": test_thresh_race();
      "rec_fill": test_rec_fill();
      default: found = 1'b0;
    endcase
  endtask

  // Resets, races and framing
  task automatic run_reset_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "parity": test_parity();
      "reset_traffic": test_reset_traffic();
      "reset_load": test_reset_load();
      "races": test_races();
      "reset_short": test_reset_short();
      "framing_edges": test_framing_edges();
      "parity_5": test_parity();
      "perr_both", "perr_both_5": test_perr_both();
      "perr_clear_race": test_perr_clear_race();
      "reset_random_start", "reset_random_start_32": test_reset_random_start(START_RESET_CYCLES);
      "reset_random_short": test_reset_random_start(1);
      "reset_short_features", "reset_short_features_2", "reset_short_features_3":
      test_reset_short_features();
      default: found = 1'b0;
    endcase
  endtask

  // Register map and counters
  task automatic run_register_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "csr_map": test_csr_map();
      "counter_limits": test_counter_limits();
      default: found = 1'b0;
    endcase
  endtask

  // Model bank swaps under traffic
  task automatic run_swap_traffic_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "swap_full_rate", "swap_full_rate_long": test_swap_full_rate();
      "swap_direct_load": test_swap_direct_load();
      "swap_write_hold": test_swap_write_hold();
      "swap_bg_load": test_swap_bg_load();
      default: found = 1'b0;
    endcase
  endtask

  // Model bank swap control
  task automatic run_swap_control_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "swap_after_reset": test_swap_after_reset();
      "swap_registers": test_swap_registers();
      "swap_races": test_swap_races();
      "swap_load_errors": test_swap_load_errors();
      "swap_refused": test_swap_refused();
      "swap_parity": test_swap_parity();
      "swap_reset": test_swap_reset();
      "swap_write_at_once": test_swap_write_at_once();
      default: found = 1'b0;
    endcase
  endtask

  initial begin
    bit found;
    wait (tests_ready);
    void'($urandom(seed));
    run_stream_test(test_name, found);
    group_done(found);
  end

  initial begin
    bit found;
    wait (tests_ready);
    void'($urandom(seed));
    run_load_test(test_name, found);
    group_done(found);
  end

  initial begin
    bit found;
    wait (tests_ready);
    void'($urandom(seed));
    run_reset_test(test_name, found);
    group_done(found);
  end

  initial begin
    bit found;
    wait (tests_ready);
    void'($urandom(seed));
    run_register_test(test_name, found);
    group_done(found);
  end

  initial begin
    bit found;
    wait (tests_ready);
    void'($urandom(seed));
    run_swap_traffic_test(test_name, found);
    group_done(found);
  end

  initial begin
    bit found;
    wait (tests_ready);
    void'($urandom(seed));
    run_swap_control_test(test_name, found);
    group_done(found);
  end

  initial begin
    bit found;
    wait (tests_ready);
    void'($urandom(seed));
    run_ecc_test(test_name, found);
    group_done(found);
  end

  initial begin
    bit found;
    wait (tests_ready);
    void'($urandom(seed));
    run_scrub_test(test_name, found);
    group_done(found);
  end

  initial begin
    bit found;
    wait (tests_ready);
    void'($urandom(seed));
    run_fence_test(test_name, found);
    group_done(found);
  end

  initial begin
    bit found;
    wait (tests_ready);
    void'($urandom(seed));
    run_hist_test(test_name, found);
    group_done(found);
  end

  initial begin
    bit found;
    wait (tests_ready);
    void'($urandom(seed));
    run_random_test(test_name, found);
    group_done(found);
  end

  initial begin
    bit found;
    wait (tests_ready);
    void'($urandom(seed));
    run_limit_test(test_name, found);
    group_done(found);
  end

  initial begin
    bit found;
    wait (tests_ready);
    void'($urandom(seed));
    run_ch2_test(test_name, found);
    group_done(found);
  end

  // Watchdog and progress
  initial begin
    @(posedge clk);
    while (max_cycles == 0 || cycle < max_cycles) begin
      @(posedge clk);
      if (cycle % PROGRESS_CYCLES == 0) begin
        $display("tb: cycle %0d, event %0d, %0d triggers, %0d records", cycle,
                 u_stream.current_index, u_trig.triggers, u_sb.records);
      end
    end
    $fatal(1, "tb: watchdog expired at cycle %0d in test %s", cycle, test_name);
  end

endmodule
