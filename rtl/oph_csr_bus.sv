// Register block AXI4-Lite slave

module oph_csr_bus
  import oph_pkg::*;
  import oph_csr_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic                   i_csr_awvalid,
  output logic                   o_csr_awready,
  /* verilator lint_off UNUSEDSIGNAL */
  // Address bits 1:0 are ignored, as every register is a whole word.
  input  csr_addr_t              i_csr_awaddr,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                   i_csr_wvalid,
  output logic                   o_csr_wready,
  input  csr_data_t              i_csr_wdata,
  input  csr_strb_t              i_csr_wstrb,
  output logic                   o_csr_bvalid,
  input  logic                   i_csr_bready,
  output logic             [1:0] o_csr_bresp,
  input  logic                   i_csr_arvalid,
  output logic                   o_csr_arready,
  /* verilator lint_off UNUSEDSIGNAL */
  // Address bits 1:0 are ignored, as every register is a whole word.
  input  csr_addr_t              i_csr_araddr,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                   o_csr_rvalid,
  input  logic                   i_csr_rready,
  output csr_data_t              o_csr_rdata,
  output logic             [1:0] o_csr_rresp,
  output logic                   o_write,
  output csr_addr_t              o_write_address,
  output csr_data_t              o_write_data,
  output group_strobes_t         o_group_strobe,
  output thresh_strobes_t        o_thresh_strobe,
  output thresh_data_t           o_thresh_data,
  output csr_data_t              o_limit_map_data,
  output csr_strb_t              o_limit_map_strobe,
  output csr_data_t              o_limit_ch2_data,
  output csr_strb_t              o_merge_strobe,
  output logic                   o_write_decision,
  output bank_t                  o_write_bank,
  input  logic                   i_write_held,
  output logic                   o_read,
  output group_slices_t          o_group_read,
  output group_addresses_t       o_group_read_address,
  input  csr_data_t              i_read_data,
  output logic                   o_hist_write_pending,
  output logic                   o_hist_write,
  output hist_word_t             o_hist_write_address,
  output csr_data_t              o_hist_write_data,
  output csr_strb_t              o_hist_write_strobe,
  output logic                   o_hist_read,
  output hist_word_t             o_hist_read_address,
  input  logic                   i_hist_read_valid,
  input  csr_data_t              i_hist_read_data
);

  // Write data buffer: the data and strobes, and copies of them for the histogram unit, the
  // groups, each bank and region of thresholds, the limit maps, the trigger limit and second
  // channel groups together, and the load address
  localparam int THRESH_COPIES = NUM_BANKS * NUM_REGIONS;
  localparam int STRB_W = CSR_DATA_W / 8;
  localparam int WRITE_BUFFER_W =
      (4 + THRESH_COPIES) * CSR_DATA_W + (4 + NUM_GROUPS + THRESH_COPIES) * STRB_W;
  // A register that holds its value takes its load enable on up to three pins of its input
  // gate, so a slice of 8 bits keeps each copy of the enable under 32 loads.
  localparam int WRITE_SLICE_W = 8;

  // Bus state
  logic active_r;
  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic b_fire;
  logic r_fire;
  logic aw_full_r;
  csr_word_t aw_word_r;
  csr_addr_t aw_address;
  logic aw_decision_r;
  bank_t aw_bank_r;
  logic w_full_r;
  logic w_full_nxt;
  logic w_empty_nxt;
  logic [WRITE_BUFFER_W-1:0] write_buffer_in;
  logic [WRITE_BUFFER_W-1:0] write_buffer;
  csr_data_t w_data;
  csr_strb_t w_strb;
  group_strobes_t group_strb;
  thresh_strobes_t thresh_strb;
  thresh_data_t thresh_data;
  csr_data_t limit_map_data;
  csr_strb_t limit_map_strb;
  csr_data_t limit_ch2_data;
  csr_strb_t merge_strb;
  logic write_ready;
  logic commit;
  logic bvalid_r;
  logic [1:0] bresp_r;

  // Histogram writes, with their own copies of the address, data and strobes
  logic aw_hist_r;
  hist_word_t hist_write_word_r;
  csr_data_t hist_write_data;
  csr_strb_t hist_write_strobe;
  logic hist_write_pending;

  // Read pipeline
  logic read_busy_r;
  logic read_step1_r;
  logic read_step2_r;
  group_slices_t group_read_r;
  csr_word_t read_word_r;
  csr_word_t group_word_r[NUM_GROUPS];
  csr_addr_t read_address;
  logic read_hit_r;
  csr_slices_t rdata_hit_r;
  logic rvalid_r;
  csr_data_t rdata_next;
  csr_data_t rdata;
  logic rdata_load_early;
  logic [1:0] rresp_r;

  // Histogram reads, answered by the unit after a wait
  logic read_hist_r;
  logic hist_read_r;
  hist_word_t hist_read_word_r;
  logic hist_wait_r;
  logic hist_answer;
  csr_slices_t hist_load_r;
  csr_data_t hist_data_r;

  // Open the ports one cycle after reset
  // Deriving the readies from a register keeps them low in every cycle that
  // follows an edge with reset asserted, and high in the first cycle after it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
    end
  end

  assign o_csr_awready = active_r && !aw_full_r;
  assign o_csr_wready = active_r && !w_full_r;
  assign o_csr_arready = active_r && !read_busy_r;

  assign aw_fire = i_csr_awvalid && o_csr_awready;
  assign w_fire = i_csr_wvalid && o_csr_wready;
  assign ar_fire = i_csr_arvalid && o_csr_arready;
  assign b_fire = bvalid_r && i_csr_bready;
  assign r_fire = rvalid_r && i_csr_rready;

  // Commit a complete write that is not held
  // The write commits from the buffers once both are full and the previous
  // response has been taken, so BVALID rises with the new value. The buffers
  // stay full while a decision register or histogram write is held, so no other
  // write is taken, and reads go on. A commit needs BVALID low, so two rises of
  // BVALID are always at least two cycles apart, which the ingest's swap and
  // fence checks rely on.
  assign write_ready = aw_full_r && w_full_r && !bvalid_r;
  assign commit = write_ready && !i_write_held;
  assign hist_write_pending = write_ready && aw_hist_r;

  assign w_full_nxt = w_fire || (w_full_r && !commit);
  assign w_empty_nxt = !w_full_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_full_r <= 1'b0;
      w_full_r  <= 1'b0;
      bvalid_r  <= 1'b0;
      bresp_r   <= RESP_OKAY;
    end else begin
      if (aw_fire) begin
        aw_full_r <= 1'b1;
      end else if (commit) begin
        aw_full_r <= 1'b0;
      end

      w_full_r <= w_full_nxt;

      if (commit) begin
        bvalid_r <= 1'b1;
        bresp_r  <= is_mapped(aw_address) ? RESP_OKAY : RESP_SLVERR;
      end else if (b_fire) begin
        bvalid_r <= 1'b0;
      end
    end
  end

  // Buffer the address, decoded for the holds
  always_ff @(posedge i_clk) begin
    if (aw_fire) begin
      aw_word_r         <= i_csr_awaddr[CSR_ADDR_W-1:WORD_LSB];
      aw_decision_r     <= is_decision(i_csr_awaddr[CSR_ADDR_W-1:ROW_LSB]);
      aw_bank_r         <= i_csr_awaddr[BANK_BIT];
      aw_hist_r         <= is_hist_writable(i_csr_awaddr[CSR_ADDR_W-1:WORD_LSB]);
      hist_write_word_r <= i_csr_awaddr[WORD_LSB+:HIST_REG_ADDR_W];
    end
  end

  // Take the write data and strobes in every cycle in which WREADY is high
  // Loaded under the handshake, WVALID would enable some 460 register bits, so the buffer
  // loads under registered copies of WREADY instead, formed from its next state. It stops at
  // the handshake's data. WREADY rises again only after the commit, so the data stays
  // through the cycle in which BVALID rises, and what the buffer takes after that is never
  // used. The threshold registers take most of the write loads, so each of their copies
  // serves eight of them. The limit maps and the bucket registers take eight loads a bit each,
  // which the groups' shared copy has no room for, so they have copies of their own. A byte
  // merge takes up to three gate pins per bit of a strobe's byte, so the control group merges
  // LOAD_ADDR_LO from a strobe copy of its own and SWAP_SEQ from the group's copy.
  assign write_buffer_in = {
    {THRESH_COPIES{i_csr_wdata}},
    {THRESH_COPIES{i_csr_wstrb}},
    {NUM_GROUPS{i_csr_wstrb}},
    i_csr_wstrb,
    i_csr_wdata,
    i_csr_wstrb,
    i_csr_wdata,
    i_csr_wdata,
    i_csr_wstrb,
    i_csr_wdata,
    i_csr_wstrb
  };

  oph_slice_reg #(
    .WIDTH(WRITE_BUFFER_W),
    .SLICE(WRITE_SLICE_W)
  ) u_write_buffer (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_load_early(w_empty_nxt),
    .i_data      (write_buffer_in),
    .o_data      (write_buffer)
  );

  assign {
    thresh_data,
    thresh_strb,
    group_strb,
    merge_strb,
    limit_map_data,
    limit_map_strb,
    limit_ch2_data,
    hist_write_data,
    hist_write_strobe,
    w_data,
    w_strb
  } = write_buffer;

  assign aw_address = {aw_word_r, WORD_LSB'(0)};

  // Read step 1, take the address
  // A read of the histogram window skips the response of step 3 and waits for
  // the unit's answer, which loads the read data a cycle after it arrives.
  assign hist_answer = hist_wait_r && i_hist_read_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_busy_r <= 1'b0;
      read_step1_r <= 1'b0;
      group_read_r <= '0;
      read_step2_r <= 1'b0;
      read_hist_r <= 1'b0;
      hist_read_r <= 1'b0;
      hist_wait_r <= 1'b0;
      hist_load_r <= '0;
      rvalid_r <= 1'b0;
      rresp_r <= RESP_OKAY;
    end else begin
      if (ar_fire) begin
        read_busy_r <= 1'b1;
      end else if (r_fire) begin
        read_busy_r <= 1'b0;
      end
      read_step1_r <= ar_fire;
      group_read_r <= {NUM_GROUPS * NUM_SLICES{ar_fire}};
      read_step2_r <= read_step1_r;
      if (ar_fire) begin
        read_hist_r <= is_hist(i_csr_araddr[CSR_ADDR_W-1:WORD_LSB]);
      end
      hist_read_r <= ar_fire && is_hist(i_csr_araddr[CSR_ADDR_W-1:WORD_LSB]);
      if (ar_fire) begin
        hist_wait_r <= is_hist(i_csr_araddr[CSR_ADDR_W-1:WORD_LSB]);
      end else if (i_hist_read_valid) begin
        hist_wait_r <= 1'b0;
      end
      hist_load_r <= {NUM_SLICES{hist_answer}};
      if ((read_step2_r && !read_hist_r) || hist_load_r[0]) begin
        rvalid_r <= 1'b1;
        rresp_r  <= read_hit_r ? RESP_OKAY : RESP_SLVERR;
      end else if (r_fire) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  // Take the address for the map decode, and a copy for each group's decode
  always_ff @(posedge i_clk) begin
    if (ar_fire) begin
      read_word_r <= i_csr_araddr[CSR_ADDR_W-1:WORD_LSB];
      for (int g = 0; g < NUM_GROUPS; g++) begin
        group_word_r[g] <= i_csr_araddr[CSR_ADDR_W-1:WORD_LSB];
      end
      hist_read_word_r <= i_csr_araddr[WORD_LSB+:HIST_REG_ADDR_W];
    end
  end

  // Take the unit's data in every cycle
  // An enable from the unit's valid would put 32 more loads on the unit's register, so the
  // registered copies of the valid below pick the data instead.
  always_ff @(posedge i_clk) begin
    hist_data_r <= i_hist_read_data;
  end

  // Read step 2, the register groups take their values
  assign read_address = {read_word_r, WORD_LSB'(0)};

  // The histogram window is mapped, but its data comes from the unit, not the groups
  always_ff @(posedge i_clk) begin
    if (read_step1_r) begin
      read_hit_r  <= is_mapped(read_address);
      rdata_hit_r <= {NUM_SLICES{is_mapped(read_address) && !is_hist(read_word_r)}};
    end
  end

  // Read step 3, merge the groups or take the unit's answer, a slice per copy of its enable
  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_rdata_slice
    assign rdata_next[s*SLICE_W+:SLICE_W] =
        (rdata_hit_r[s] ? i_read_data[s*SLICE_W+:SLICE_W] : '0) |
        (hist_load_r[s] ? hist_data_r[s*SLICE_W+:SLICE_W] : '0);
  end

  assign rdata_load_early = read_step1_r || hist_answer;

  oph_slice_reg #(
    .WIDTH(CSR_DATA_W),
    .SLICE(SLICE_W)
  ) u_rdata (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_load_early(rdata_load_early),
    .i_data      (rdata_next),
    .o_data      (rdata)
  );

  // Outputs
  assign o_csr_bvalid = bvalid_r;
  assign o_csr_bresp = bresp_r;
  assign o_csr_rvalid = rvalid_r;
  assign o_csr_rdata = rdata;
  assign o_csr_rresp = rresp_r;
  assign o_write = commit;
  assign o_write_address = aw_address;
  assign o_write_data = w_data;
  assign o_group_strobe = group_strb;
  assign o_thresh_strobe = thresh_strb;
  assign o_thresh_data = thresh_data;
  assign o_limit_map_data = limit_map_data;
  assign o_limit_map_strobe = limit_map_strb;
  assign o_limit_ch2_data = limit_ch2_data;
  assign o_merge_strobe = merge_strb;
  assign o_write_decision = aw_decision_r;
  assign o_write_bank = aw_bank_r;
  assign o_read = read_step1_r;
  assign o_group_read = group_read_r;
  assign o_hist_write_pending = hist_write_pending;
  assign o_hist_write = commit && aw_hist_r;
  assign o_hist_write_address = hist_write_word_r;
  assign o_hist_write_data = hist_write_data;
  assign o_hist_write_strobe = hist_write_strobe;
  assign o_hist_read = hist_read_r;
  assign o_hist_read_address = hist_read_word_r;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : gen_group_address
    assign o_group_read_address[g] = {group_word_r[g], WORD_LSB'(0)};
  end

  // Assertions
`ifndef SYNTHESIS
  logic [1:0] writes_open_r;
  logic [1:0] data_open_r;

  // Count requests without a response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writes_open_r <= '0;
      data_open_r   <= '0;
    end else begin
      writes_open_r <= writes_open_r + 2'(aw_fire) - 2'(b_fire);
      data_open_r   <= data_open_r + 2'(w_fire) - 2'(b_fire);
    end
  end

  bvalid_held_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && o_csr_bvalid && !i_csr_bready |=> o_csr_bvalid && $stable(
      o_csr_bresp
  ))
  else $error("oph_csr_bus: write response dropped or changed while stalled");

  rvalid_held_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && o_csr_rvalid && !i_csr_rready |=>
      o_csr_rvalid && $stable(
      o_csr_rdata
  ) && $stable(
      o_csr_rresp
  ))
  else $error("oph_csr_bus: read response dropped or changed while stalled");

  one_write_response_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      o_csr_bvalid |-> writes_open_r != '0 && data_open_r != '0)
  else $error("oph_csr_bus: write response without a request");

  writes_bounded_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      writes_open_r <= 2'd2 && data_open_r <= 2'd2)
  else $error("oph_csr_bus: more than two writes open");

  one_read_response_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      o_csr_rvalid |-> read_busy_r && !read_step1_r && !read_step2_r)
  else $error("oph_csr_bus: read response without a request");

  read_alone_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      ar_fire |-> !read_busy_r && !o_csr_rvalid)
  else $error("oph_csr_bus: read accepted while one is open");

  response_after_commit_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n)) $past(
      i_rst_n
  ) && $rose(
      o_csr_bvalid
  ) |-> $past(
      commit
  ))
  else $error("oph_csr_bus: write response without a commit");

  // Two rises of BVALID are at least two cycles apart
  bvalid_spacing_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   i_rst_n && commit |=> !commit)
  else $error("oph_csr_bus: write responses closer than two cycles");

  // The groups see the committed write through the cycle of its response
  write_data_kept_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   i_rst_n && commit |=> $stable(
      w_data
  ) && $stable(
      w_strb
  ) && $stable(
      aw_word_r
  ))
  else $error("oph_csr_bus: write replaced in the cycle of its response");

  // The hold decodes follow the buffered address
  hold_decode_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      aw_full_r |-> aw_decision_r == is_decision(
      aw_address[CSR_ADDR_W-1:4]
  ) && aw_bank_r == aw_address[BANK_BIT] && aw_hist_r == is_hist_writable(
      aw_word_r
  ) && hist_write_word_r == aw_address[WORD_LSB+:HIST_REG_ADDR_W])
  else $error("oph_csr_bus: held write decoded from another address");

  // A histogram write leaves only from a complete buffer that is not held
  hist_write_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      o_hist_write |-> o_hist_write_pending && !i_write_held &&
      o_hist_write_data == w_data && o_hist_write_strobe == w_strb)
  else $error("oph_csr_bus: histogram write outside its pending buffer");

  // The unit answers each histogram read once, after its request
  hist_request_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      o_hist_read |-> read_hist_r && hist_wait_r &&
      hist_read_word_r == read_address[WORD_LSB+:HIST_REG_ADDR_W])
  else $error("oph_csr_bus: histogram read request without its read");

  hist_answer_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   i_hist_read_valid |-> hist_wait_r)
  else $error("oph_csr_bus: histogram answer without a read waiting");

  hist_wait_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      hist_wait_r |-> read_busy_r && read_hist_r && !rvalid_r && hist_load_r == '0)
  else $error("oph_csr_bus: histogram wait outside its read");

  // Every copy follows its original
  read_copies_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      group_read_r == {NUM_GROUPS * NUM_SLICES{read_step1_r}}
      && hist_load_r == {NUM_SLICES{hist_load_r[0]}}
      && (!read_step2_r || rdata_hit_r == {NUM_SLICES{read_hit_r && !read_hist_r}}))
  else $error("oph_csr_bus: read copies differ from their originals");

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : gen_address_check
    address_copy_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        !read_busy_r || group_word_r[g] == read_word_r)
    else $error("oph_csr_bus: read address copy of group %0d differs", g);
  end

  strobe_copies_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      (!w_full_r && !bvalid_r) || (group_strb == {NUM_GROUPS{w_strb}} &&
      thresh_strb == {NUM_BANKS * NUM_REGIONS{w_strb}} &&
      thresh_data == {NUM_BANKS * NUM_REGIONS{w_data}} && limit_map_data == w_data &&
      limit_map_strb == w_strb && limit_ch2_data == w_data && merge_strb == w_strb))
  else $error("oph_csr_bus: write strobe copies differ from their original");

  reset_quiet_a :
  assert property (@(posedge i_clk) !i_rst_n |=>
      !o_csr_awready && !o_csr_wready && !o_csr_arready && !o_csr_bvalid && !o_csr_rvalid &&
      !o_write && !o_read && !o_hist_write_pending && !o_hist_read)
  else $error("oph_csr_bus: port active after reset");
`endif
`ifdef FORMAL
  logic address_copies;

  always_comb begin
    address_copies = 1'b1;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      address_copies &= group_word_r[g] == read_word_r;
    end
  end

  copies_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (group_read_r == {NUM_GROUPS * NUM_SLICES{read_step1_r}} &&
                    hist_load_r == {NUM_SLICES{hist_load_r[0]}} &&
                    (!read_step2_r || rdata_hit_r == {NUM_SLICES{read_hit_r && !read_hist_r}}) &&
                    (!read_busy_r || address_copies) &&
                    ((!w_full_r && !bvalid_r) ||
                     (group_strb == {NUM_GROUPS{w_strb}} &&
                      thresh_strb == {NUM_BANKS * NUM_REGIONS{w_strb}} &&
                      thresh_data == {NUM_BANKS * NUM_REGIONS{w_data}} &&
                      limit_map_data == w_data && limit_map_strb == w_strb &&
                      limit_ch2_data == w_data && merge_strb == w_strb))));
`endif

endmodule
