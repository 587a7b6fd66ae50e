// Proof wrappers under random stimulus

module oph_tb_formal
  import oph_pkg::*;
#(
  // The test runner sets it for every bench, and the wrappers do not use it
  parameter int NUM_LANES = NUM_LANES_REDUCED
);

  localparam int CYCLES = 60000;
  localparam int RESET_AT = CYCLES / 2;
  localparam int FIFO_WIDTH = 4;

  logic clk;
  logic rst_n;
  string test_name;
  int seed;
  int cycle;
  int errors;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Units held in reset unless under test
  logic run_fifo;
  logic run_merge;
  logic run_ingest;
  logic run_decide;
  logic run_rec;
  logic run_csr;
  logic run_load;

  // Random helpers
  function automatic logic chance(input int percent);
    return ($urandom_range(99) < percent);
  endfunction

  // FIFO, at the two proof depths
  logic fifo3_push;
  logic fifo3_pop;
  logic fifo3_watch;
  logic [FIFO_WIDTH-1:0] fifo3_data;
  logic fifo3_empty;
  logic fifo3_full;
  logic fifo4_push;
  logic fifo4_pop;
  logic fifo4_watch;
  logic [FIFO_WIDTH-1:0] fifo4_data;
  logic fifo4_empty;
  logic fifo4_full;

  oph_formal_fifo #(
    .DEPTH(3),
    .WIDTH(FIFO_WIDTH)
  ) u_fifo3 (
    .i_clk  (clk),
    .i_rst_n(rst_n && run_fifo),
    .i_push (fifo3_push),
    .i_data (fifo3_data),
    .i_pop  (fifo3_pop),
    .i_watch(fifo3_watch),
    .o_empty(fifo3_empty),
    .o_full (fifo3_full)
  );

  oph_formal_fifo #(
    .DEPTH(4),
    .WIDTH(FIFO_WIDTH)
  ) u_fifo4 (
    .i_clk  (clk),
    .i_rst_n(rst_n && run_fifo),
    .i_push (fifo4_push),
    .i_data (fifo4_data),
    .i_pop  (fifo4_pop),
    .i_watch(fifo4_watch),
    .o_empty(fifo4_empty),
    .o_full (fifo4_full)
  );

  // Merge
  logic merge_meta_valid;
  event_meta_t merge_meta;
  logic [NUM_ENGINES-1:0] merge_result_valid;
  engine_result_t merge_result[NUM_ENGINES];
  logic merge_due;
  logic merge_engine;
  seq_t merge_result_seq;
  logic merge_push_allowed;
  seq_t merge_push_seq;
  region_t merge_regions[$];

  oph_formal_merge u_merge (
    .i_clk          (clk),
    .i_rst_n        (rst_n && run_merge),
    .i_meta_valid   (merge_meta_valid),
    .i_meta         (merge_meta),
    .i_result_valid (merge_result_valid),
    .i_result       (merge_result),
    .o_result_due   (merge_due),
    .o_result_engine(merge_engine),
    .o_result_seq   (merge_result_seq),
    .o_push_allowed (merge_push_allowed),
    .o_push_seq     (merge_push_seq)
  );

  // Ingest
  logic ingest_tvalid;
  logic [AXIS_DATA_W-1:0] ingest_tdata;
  logic [FEAT_USER_W-1:0] ingest_tuser;
  logic ingest_tlast;
  logic ingest_model_valid;
  logic ingest_hold;
  logic ingest_load_request;
  logic ingest_tready;
  int ingest_beats_left;

  oph_formal_ingest u_ingest (
    .i_clk         (clk),
    .i_rst_n       (rst_n && run_ingest),
    .i_feat_tvalid (ingest_tvalid),
    .i_feat_tdata  (ingest_tdata),
    .i_feat_tuser  (ingest_tuser),
    .i_feat_tlast  (ingest_tlast),
    .i_model_valid (ingest_model_valid),
    .i_hold        (ingest_hold),
    .i_load_request(ingest_load_request),
    .o_feat_tready (ingest_tready)
  );

  // Decide
  logic decide_event_valid;
  merged_event_t decide_event;
  logic [NUM_REGIONS-1:0][NUM_CLASSES-1:0] decide_class_en;
  score_t [NUM_REGIONS-1:0][NUM_CLASSES-1:0] decide_thresh;
  code_t [NUM_REGIONS-1:0][NUM_CLASSES-1:0] decide_code;

  oph_formal_decide u_decide (
    .i_clk        (clk),
    .i_rst_n      (rst_n && run_decide),
    .i_event_valid(decide_event_valid),
    .i_event      (decide_event),
    .i_class_en   (decide_class_en),
    .i_thresh     (decide_thresh),
    .i_code       (decide_code)
  );

  // Record FIFO
  logic rec_decision_valid;
  decision_t rec_decision;
  logic rec_tready;
  logic rec_tvalid;
  logic rec_allowed;
  int rec_ready_percent;
  int rec_decision_percent;

  oph_formal_rec u_rec (
    .i_clk             (clk),
    .i_rst_n           (rst_n && run_rec),
    .i_decision_valid  (rec_decision_valid),
    .i_decision        (rec_decision),
    .i_rec_tready      (rec_tready),
    .o_rec_tvalid      (rec_tvalid),
    .o_decision_allowed(rec_allowed)
  );

  // Register block
  logic csr_awvalid;
  logic [CSR_ADDR_W-1:0] csr_awaddr;
  logic csr_wvalid;
  logic [CSR_DATA_W-1:0] csr_wdata;
  logic [3:0] csr_wstrb;
  logic csr_bready;
  logic csr_arvalid;
  logic [CSR_ADDR_W-1:0] csr_araddr;
  logic csr_rready;
  logic csr_model_valid;
  logic csr_load_busy;
  logic csr_ingest_closed;
  logic csr_load_done;
  logic csr_load_error;
  load_error_e csr_load_error_code;
  logic [31:0] csr_load_crc;
  logic [31:0] csr_load_cycles;
  logic csr_load_start_ignored;
  logic [6:0] csr_counts;
  logic [NUM_ENGINES-1:0] csr_perr_valid;
  parity_report_t csr_perr[NUM_ENGINES];
  logic csr_awready;
  logic csr_wready;
  logic csr_bvalid;
  logic csr_arready;
  logic csr_rvalid;

  oph_formal_csr u_csr (
    .i_clk               (clk),
    .i_rst_n             (rst_n && run_csr),
    .i_csr_awvalid       (csr_awvalid),
    .i_csr_awaddr        (csr_awaddr),
    .i_csr_wvalid        (csr_wvalid),
    .i_csr_wdata         (csr_wdata),
    .i_csr_wstrb         (csr_wstrb),
    .i_csr_bready        (csr_bready),
    .i_csr_arvalid       (csr_arvalid),
    .i_csr_araddr        (csr_araddr),
    .i_csr_rready        (csr_rready),
    .i_model_valid       (csr_model_valid),
    .i_load_busy         (csr_load_busy),
    .i_ingest_closed     (csr_ingest_closed),
    .i_load_done         (csr_load_done),
    .i_load_error        (csr_load_error),
    .i_load_error_code   (csr_load_error_code),
    .i_load_crc          (csr_load_crc),
    .i_load_cycles       (csr_load_cycles),
    .i_load_start_ignored(csr_load_start_ignored),
    .i_count_accepted    (csr_counts[0]),
    .i_count_overrun     (csr_counts[1]),
    .i_count_rejected    (csr_counts[2]),
    .i_count_framing     (csr_counts[3]),
    .i_count_rec_sent    (csr_counts[4]),
    .i_count_rec_dropped (csr_counts[5]),
    .i_count_parity      (csr_counts[6]),
    .i_perr_valid        (csr_perr_valid),
    .i_perr              (csr_perr),
    .o_csr_awready       (csr_awready),
    .o_csr_wready        (csr_wready),
    .o_csr_bvalid        (csr_bvalid),
    .o_csr_arready       (csr_arready),
    .o_csr_rvalid        (csr_rvalid)
  );

  // Loader with a DRAM that answers every burst in order
  logic load_start;
  logic [AXI_ADDR_W-1:0] load_start_addr;
  logic load_pipe_idle;
  logic load_arready;
  logic load_rvalid;
  logic [AXI_DATA_W-1:0] load_rdata;
  logic [1:0] load_rresp;
  logic load_rlast;
  logic [NUM_ENGINES-1:0] load_readback_done;
  logic [NUM_ENGINES-1:0] load_readback_mismatch;
  logic [NUM_ENGINES-1:0] load_readback_parity_err;
  logic load_closed;
  logic load_burst_open;
  logic load_burst_last;
  logic load_rready;
  int load_beat;
  int load_readback_wait;
  image_header_t load_header;

  oph_formal_load #(
    .NUM_LANES(NUM_LANES_REDUCED)
  ) u_load (
    .i_clk                (clk),
    .i_rst_n              (rst_n && run_load),
    .i_start              (load_start),
    .i_start_addr         (load_start_addr),
    .i_pipe_idle          (load_pipe_idle),
    .i_dram_arready       (load_arready),
    .i_dram_rvalid        (load_rvalid),
    .i_dram_rdata         (load_rdata),
    .i_dram_rresp         (load_rresp),
    .i_dram_rlast         (load_rlast),
    .i_readback_done      (load_readback_done),
    .i_readback_mismatch  (load_readback_mismatch),
    .i_readback_parity_err(load_readback_parity_err),
    .o_ingest_closed      (load_closed),
    .o_burst_open         (load_burst_open),
    .o_burst_last         (load_burst_last),
    .o_dram_rready        (load_rready)
  );

  // Pick a register address, mostly mapped
  function automatic logic [CSR_ADDR_W-1:0] csr_address();
    if (chance(20)) begin
      return CSR_ADDR_W'($urandom());
    end
    return CSR_ADDR_W'($urandom_range(12'h27F));
  endfunction

  // Drive every input after the falling edge
  always @(negedge clk) begin
    // FIFO, within its push and pop rules
    fifo3_push = chance(50) && !fifo3_full;
    fifo3_pop = chance(45) && !fifo3_empty;
    fifo3_data = FIFO_WIDTH'($urandom());
    fifo3_watch = chance(25);
    fifo4_push = chance(55) && !fifo4_full;
    fifo4_pop = chance(45) && !fifo4_empty;
    fifo4_data = FIFO_WIDTH'($urandom());
    fifo4_watch = chance(25);

    // Merge: metadata from the ingest and results from the engines
    merge_meta_valid = merge_push_allowed && chance(70);
    merge_meta.seq = merge_push_seq;
    merge_meta.engine = merge_push_seq[0];
    merge_meta.region = region_t'($urandom());
    merge_meta.coord = coord_t'({$urandom(), $urandom()});
    merge_result_valid = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        merge_result[engine].scores[class_index] = score_t'($urandom());
      end
      merge_result[engine].parity_error = chance(5);
      merge_result[engine].seq = seq_t'($urandom());
      merge_result[engine].region = region_t'($urandom());
    end
    if (merge_due) begin
      merge_result_valid[merge_engine] = 1'b1;
      merge_result[merge_engine].seq = merge_result_seq;
      merge_result[merge_engine].region = merge_regions.pop_front();
    end
    if (merge_meta_valid) begin
      merge_regions.push_back(merge_meta.region);
    end

    // Ingest: mostly whole events, some short, long or early ones
    if (ingest_tvalid && ingest_tready) begin
      ingest_beats_left = ingest_beats_left - 1;
    end
    ingest_tvalid = chance(90);
    if (ingest_beats_left <= 0) begin
      ingest_beats_left = chance(80) ? BEATS_PER_EVENT : $urandom_range(1, 11);
    end
    ingest_tlast = (ingest_beats_left == 1) || chance(1);
    ingest_tdata = {4{$urandom()}};
    ingest_tuser = FEAT_USER_W'({$urandom(), $urandom()});
    ingest_model_valid = !chance(3);
    ingest_hold = chance(2);
    if (chance(1)) begin
      ingest_load_request = !ingest_load_request;
    end

    // Decide: events at any rate and changing thresholds
    decide_event_valid = chance(40);
    decide_event.parity_error = chance(5);
    decide_event.meta = event_meta_t'({$urandom(), $urandom(), $urandom()});
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      decide_event.scores[class_index] = score_t'($urandom());
    end
    if (chance(2)) begin
      decide_class_en = {$urandom()};
      for (int region = 0; region < NUM_REGIONS; region++) begin
        for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          decide_thresh[region][class_index] = score_t'($urandom());
          decide_code[region][class_index]   = code_t'($urandom());
        end
      end
    end

    // Record FIFO: decisions an event slot apart, a sink that stalls in phases
    if (chance(1)) begin
      rec_ready_percent = chance(50) ? 2 : 95;
      rec_decision_percent = $urandom_range(30, 100);
    end
    rec_decision_valid = rec_allowed && chance(rec_decision_percent);
    rec_decision = decision_t'({
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    });
    rec_tready = chance(rec_ready_percent);

    // Register block: a master that holds requests until taken
    if (!csr_awvalid || csr_awready) begin
      csr_awvalid = chance(40);
      csr_awaddr  = csr_address();
    end
    if (!csr_wvalid || csr_wready) begin
      csr_wvalid = chance(40);
      csr_wdata  = $urandom();
      csr_wstrb  = 4'($urandom());
    end
    if (!csr_arvalid || csr_arready) begin
      csr_arvalid = chance(40);
      csr_araddr  = csr_address();
    end
    csr_bready = chance(60);
    csr_rready = chance(60);
    csr_model_valid = chance(90);
    csr_load_busy = chance(10);
    csr_ingest_closed = chance(10);
    csr_load_done = chance(2);
    csr_load_error = !csr_load_done && chance(2);
    csr_load_error_code = load_error_e'($urandom_range(7));
    csr_load_crc = $urandom();
    csr_load_cycles = $urandom();
    csr_load_start_ignored = chance(2);
    csr_counts = 7'($urandom());
    csr_perr_valid = NUM_ENGINES'($urandom()) & {NUM_ENGINES{chance(5)}};

    // Loader: starts, a pipeline that drains, DRAM bursts and readback
    if (u_load.start_taken) begin
      load_beat = 0;
    end else if (load_rvalid && load_rready) begin
      load_beat = load_beat + 1;
    end
    load_start = chance(1);
    load_start_addr = AXI_ADDR_W'({$urandom(), $urandom()});
    if (!chance(10)) begin
      load_start_addr[LOAD_ALIGN_BITS-1:0] = '0;
    end
    load_pipe_idle = u_load.drained_r || chance(20);
    load_arready = chance(70);
    load_rvalid = load_burst_open && chance(80);
    load_rlast = load_burst_last;
    load_rresp = chance(1) && chance(5) ? 2'b10 : 2'b00;
    load_header = '0;
    load_header.magic = IMAGE_MAGIC;
    load_header.version = IMAGE_VERSION;
    load_header.lanes = 8'(NUM_LANES_REDUCED);
    load_header.slots = 8'(NUM_SLOTS);
    load_header.depth = 8'(DEPTH);
    load_header.classes = 8'(NUM_CLASSES);
    load_header.regions = 8'(NUM_REGIONS);
    load_header.beats = 32'(image_beats(NUM_LANES_REDUCED));
    load_rdata = (load_beat == 0 && !chance(10)) ?
        AXI_DATA_W'(load_header) : {$urandom(), $urandom(), $urandom(), $urandom()};
    if (u_load.readback_start) begin
      load_readback_wait = $urandom_range(5, 40);
    end else if (load_readback_wait > 0) begin
      load_readback_wait = load_readback_wait - 1;
    end
    load_readback_done = {NUM_ENGINES{load_readback_wait == 1}};
    load_readback_mismatch = NUM_ENGINES'($urandom());
    load_readback_parity_err = NUM_ENGINES'($urandom());
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      csr_perr[engine] = parity_report_t'({$urandom(), $urandom()});
      csr_perr[engine].engine = engine[0];
    end
  end

  // Clear the result queue with the merge
  always @(posedge clk) begin
    if (!(rst_n && run_merge)) begin
      merge_regions.delete();
    end
  end

  // Count the events that the checks need to have seen
  int seen_fifo;
  int seen_merge;
  int seen_start;
  int seen_overrun;
  int seen_rejected;
  int seen_framing;
  int seen_decision;
  int seen_sent;
  int seen_dropped;
  int seen_read;
  int seen_write;
  int seen_model_write;
  int seen_load_end;

  always @(posedge clk) begin
    if (rst_n) begin
      seen_fifo += int'(u_fifo3.watch_leave) + int'(u_fifo4.watch_leave);
      seen_merge += int'(u_merge.event_valid);
      seen_start += int'(|u_ingest.start);
      seen_overrun += int'(u_ingest.count_overrun);
      seen_rejected += int'(u_ingest.count_rejected);
      seen_framing += int'(u_ingest.count_framing);
      seen_decision += int'(u_decide.decision_valid);
      seen_sent += int'(u_rec.count_sent);
      seen_dropped += int'(u_rec.count_dropped);
      seen_read += int'(csr_rvalid && csr_rready);
      seen_write += int'(csr_bvalid && csr_bready);
      seen_model_write += int'(u_load.load_we);
      seen_load_end += int'((u_load.done || u_load.error) && u_load.busy_r);
    end
  end

  // Require a minimum of each checked event
  task automatic expect_seen(input string what, input int count, input int minimum);
    $display("formal: %s seen %0d times", what, count);
    if (count < minimum) begin
      $error("formal: %s seen %0d times, at least %0d needed", what, count, minimum);
      errors++;
    end
  endtask

  initial begin
    errors = 0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "formal_fifo";
    void'($urandom(seed));
    run_fifo = (test_name == "formal_fifo");
    run_merge = (test_name == "formal_merge");
    run_ingest = (test_name == "formal_ingest");
    run_decide = (test_name == "formal_decide");
    run_rec = (test_name == "formal_rec");
    run_csr = (test_name == "formal_csr");
    run_load = (test_name == "formal_load");
    if (!(run_fifo || run_merge || run_ingest || run_decide || run_rec || run_csr ||
          run_load)) begin
      $fatal(1, "unknown test %s", test_name);
    end
    $display("formal: test %s, seed %0d, %0d cycles", test_name, seed, CYCLES);

    // Idle inputs for the first edges
    ingest_beats_left = 0;
    ingest_load_request = 1'b0;
    rec_ready_percent = 95;
    rec_decision_percent = 100;
    csr_awvalid = 1'b0;
    csr_wvalid = 1'b0;
    csr_arvalid = 1'b0;
    load_beat = 0;
    load_readback_wait = 0;
    decide_class_en = '1;
    decide_thresh = '0;
    decide_code = '0;

    // Reset, run, reset again in mid-traffic and run on
    // Reset moves on the falling edge, so that the units and the assertions'
    // disable conditions see the same value at every rising edge.
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle == RESET_AT) begin
        $display("formal: reset in mid-traffic at cycle %0d", cycle);
        rst_n = 1'b0;
      end else if (cycle == RESET_AT + 3) begin
        rst_n = 1'b1;
      end
      if (cycle % 5000 == 0) begin
        $display("formal: cycle %0d", cycle);
      end
    end

    // Check that the properties were exercised
    if (run_fifo) expect_seen("watched FIFO entry leaving", seen_fifo, 100);
    if (run_merge) expect_seen("merged event", seen_merge, 1000);
    if (run_ingest) begin
      expect_seen("start", seen_start, 300);
      expect_seen("overrun", seen_overrun, 10);
      expect_seen("rejected event", seen_rejected, 10);
      expect_seen("framing error", seen_framing, 10);
    end
    if (run_decide) expect_seen("decision", seen_decision, 1000);
    if (run_rec) begin
      expect_seen("record sent", seen_sent, 300);
      expect_seen("record dropped", seen_dropped, 10);
    end
    if (run_csr) begin
      expect_seen("read response", seen_read, 300);
      expect_seen("write response", seen_write, 300);
      expect_seen("counter increment at the limit", u_csr.limits_seen, 1000);
      expect_seen("counter clear with an increment at the limit", u_csr.limit_clears_seen, 5);
    end

    if (run_load) begin
      expect_seen("model write", seen_model_write, 1000);
      expect_seen("load end", seen_load_end, 2);
    end

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  end

endmodule
