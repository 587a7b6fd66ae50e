// Lane write-back proof wrapper

module oph_formal_writeback
  import oph_pkg::*;
(
  input  logic                              i_clk,
  input  logic                              i_rst_n,
  input  logic            [      DEPTH-1:0] i_read_next,
  input  bank_t           [      DEPTH-1:0] i_read_bank,
  input  slot_t                             i_issue_slot,
  input  feature_t        [      DEPTH-1:0] i_feature,
  input  logic                              i_leaf_read_next,
  input  bank_t                             i_leaf_read_bank,
  input  bank_t                             i_load_bank,
  input  logic                              i_node_write,
  input  logic                              i_node_read,
  input  logic            [    LEVEL_W-1:0] i_node_level,
  input  logic            [NODE_ADDR_W-1:0] i_node_addr,
  input  node_data_t                        i_node_data,
  input  logic                              i_leaf_write,
  input  logic                              i_leaf_read,
  input  model_addr_t                       i_leaf_addr,
  input  logic signed     [     LEAF_W-1:0] i_leaf_data,
  input  scrub_command_t  [  NUM_BANKS-1:0] i_scrub,
  input  inject_command_t                   i_inject,
  output logic            [  NUM_BANKS-1:0] o_writeback_busy
);

  localparam lane_index_t LANE = '0;
  localparam memory_t LEAF_MEMORY = memory_t'(MEMORY_LEAF);
  localparam int COUNT_W = $clog2(WRITEBACK_DEPTH + 1);

  // Check bit rows of the Hsiao code, as the specification's table gives them
  localparam ecc_data_t [ECC_CHECK_W-1:0] CHECK_ROWS = {
    23'h6ED348, 23'h5DAAA4, 23'h3B6592, 23'h771C71, 23'h70FC0F, 23'h7003FF
  };

  typedef logic [COUNT_W-1:0] count_t;

  // Queue entries, laid out as the lane and leaf hold them
  typedef struct packed {
    logic [LEVEL_W-1:0]     level;
    logic [NODE_ADDR_W-1:0] address;
    node_word_t             word;
  } node_entry_t;

  typedef struct packed {
    model_addr_t address;
    leaf_word_t  word;
  } leaf_entry_t;

  // Copies of each queue's read pointer, one per 16 bits of an entry
  localparam int NODE_SELECTS = ($bits(node_entry_t) + 15) / 16;
  localparam int LEAF_SELECTS = ($bits(leaf_entry_t) + 15) / 16;

  // Reference decoder, written from the code table
  function automatic ecc_check_t check_bits(input ecc_data_t data);
    ecc_check_t check;
    for (int j = 0; j < ECC_CHECK_W; j++) begin
      check[j] = ^(data & CHECK_ROWS[j]);
    end
    return check;
  endfunction

  function automatic ecc_check_t column(input int bit_index);
    ecc_check_t bits;
    for (int j = 0; j < ECC_CHECK_W; j++) begin
      bits[j] = CHECK_ROWS[j][bit_index];
    end
    return bits;
  endfunction

  function automatic logic is_corrected(input ecc_data_t data, input ecc_check_t check,
                                        input int width);
    ecc_check_t syndrome;
    logic found;
    syndrome = check ^ check_bits(data);
    found = syndrome != '0 && (syndrome & (syndrome - 1'b1)) == '0;
    for (int i = 0; i < ECC_DATA_MAX_W; i++) begin
      found = found || (i < width && syndrome == column(i));
    end
    return found;
  endfunction

  function automatic ecc_data_t corrected_data(input ecc_data_t data, input ecc_check_t check,
                                               input int width);
    ecc_check_t syndrome;
    ecc_data_t fixed;
    syndrome = check ^ check_bits(data);
    fixed = data;
    for (int i = 0; i < ECC_DATA_MAX_W; i++) begin
      if (i < width && syndrome == column(i)) begin
        fixed[i] = !data[i];
      end
    end
    return fixed;
  endfunction

  // Lane and leaf, wired as in the engine
  model_addr_t leaf_addr;
  logic walk_ue;
  logic walk_ce;
  memory_t walk_memory;
  ecc_check_t walk_syndrome;
  feature_index_t [DEPTH-1:0] index;
  logic node_mismatch;
  logic node_ecc_err;
  lane_scrub_result_t [NUM_BANKS-1:0] scrub_node;
  logic [NUM_BANKS-1:0] node_writeback_busy;
  lane_sums_t sums;
  logic uncorrectable;
  logic corrected;
  slot_report_t slot_report;
  logic leaf_mismatch;
  logic leaf_ecc_err;
  lane_scrub_result_t [NUM_BANKS-1:0] scrub_result;

  oph_lane #(
    .LANE_INDEX(LANE)
  ) u_lane (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_read_next        (i_read_next),
    .i_read_bank        (i_read_bank),
    .i_issue_slot       (i_issue_slot),
    .o_index            (index),
    .i_feature          (i_feature),
    .o_leaf_addr        (leaf_addr),
    .o_walk_ue          (walk_ue),
    .o_walk_ce          (walk_ce),
    .o_walk_memory      (walk_memory),
    .o_walk_syndrome    (walk_syndrome),
    .i_load_bank        (i_load_bank),
    .i_node_write       (i_node_write),
    .i_node_read        (i_node_read),
    .i_node_level       (i_node_level),
    .i_node_addr        (i_node_addr),
    .i_node_data        (i_node_data),
    .i_clear_write      (1'b0),
    .i_clear_read       (1'b0),
    .o_readback_mismatch(node_mismatch),
    .o_readback_ecc_err (node_ecc_err),
    .i_scrub            (i_scrub),
    .i_inject           (i_inject),
    .o_scrub_node       (scrub_node),
    .o_writeback_busy   (node_writeback_busy)
  );

  oph_leaf #(
    .LANE_INDEX(LANE)
  ) u_leaf (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_read_next          (i_leaf_read_next),
    .i_read_bank          (i_leaf_read_bank),
    .i_walk_addr          (leaf_addr),
    .i_walk_ue            (walk_ue),
    .i_walk_ce            (walk_ce),
    .i_walk_memory        (walk_memory),
    .i_walk_syndrome      (walk_syndrome),
    .i_region             ('0),
    .i_accumulate_next    (1'b0),
    .i_first_next         (1'b0),
    .i_result_next        (1'b0),
    .o_sums               (sums),
    .o_uncorrectable      (uncorrectable),
    .o_corrected          (corrected),
    .o_slot_report        (slot_report),
    .i_load_bank          (i_load_bank),
    .i_leaf_write         (i_leaf_write),
    .i_leaf_read          (i_leaf_read),
    .i_leaf_addr          (i_leaf_addr),
    .i_leaf_data          (i_leaf_data),
    .i_tag_write          (1'b0),
    .i_tag_data           ('0),
    .i_tag_read           (1'b0),
    .i_clear_write        (1'b0),
    .i_clear_read         (1'b0),
    .o_readback_mismatch  (leaf_mismatch),
    .o_readback_ecc_err   (leaf_ecc_err),
    .i_scrub              (i_scrub),
    .i_inject             (i_inject),
    .i_scrub_node         (scrub_node),
    .i_node_writeback_busy(node_writeback_busy),
    .o_scrub_result       (scrub_result),
    .o_writeback_busy     (o_writeback_busy)
  );

  // Decode the commands of every RAM
  logic inject_here;
  logic [DEPTH-1:0][NUM_BANKS-1:0] node_walk;
  logic [DEPTH-1:0][NUM_BANKS-1:0] node_load;
  logic [DEPTH-1:0][NUM_BANKS-1:0] node_sweep;
  logic [DEPTH-1:0][NUM_BANKS-1:0] node_inject;
  logic [DEPTH-1:0][NUM_BANKS-1:0] node_command;
  logic [DEPTH-1:0][NUM_BANKS-1:0] node_write;
  logic [DEPTH-1:0][NUM_BANKS-1:0][NODE_ADDR_W-1:0] node_address;
  logic [DEPTH-1:0][NODE_ADDR_W-1:0] walk_address;
  logic [NUM_BANKS-1:0] leaf_walk;
  logic [NUM_BANKS-1:0] leaf_load;
  logic [NUM_BANKS-1:0] leaf_sweep;
  logic [NUM_BANKS-1:0] leaf_inject;
  logic [NUM_BANKS-1:0] leaf_command;
  logic [NUM_BANKS-1:0] leaf_write;
  model_addr_t [NUM_BANKS-1:0] leaf_address;
  logic [NUM_BANKS-1:0] node_bank_write;
  logic [NUM_BANKS-1:0] leaf_bank_write;

  assign inject_here = (i_inject.read || i_inject.write) && i_inject.lane == LANE;

  for (genvar k = 0; k < DEPTH; k++) begin : gen_walk_address
    assign walk_address[k] = NODE_ADDR_W'(u_lane.gen_level[k].walk_addr);
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      node_bank_write[b] = 1'b0;
      for (int k = 0; k < DEPTH; k++) begin
        node_walk[k][b] = i_read_next[k] && i_read_bank[k] == bank_t'(b);
        node_load[k][b] = (i_node_write || i_node_read) && i_node_level == LEVEL_W'(k) &&
            i_load_bank == bank_t'(b);
        node_sweep[k][b] = i_scrub[b].node_read && i_scrub[b].node_level == LEVEL_W'(k);
        node_inject[k][b] = inject_here && i_inject.bank == bank_t'(b) &&
            i_inject.memory == memory_t'(k);
        node_command[k][b] = node_walk[k][b] || node_load[k][b] || node_sweep[k][b] ||
            node_inject[k][b];
        node_write[k][b] = (node_load[k][b] && i_node_write) ||
            (node_inject[k][b] && i_inject.write);
        if (node_walk[k][b]) begin
          node_address[k][b] = walk_address[k];
        end else if (node_load[k][b]) begin
          node_address[k][b] = i_node_addr;
        end else if (node_sweep[k][b]) begin
          node_address[k][b] = i_scrub[b].node_address;
        end else begin
          node_address[k][b] = NODE_ADDR_W'(i_inject.address);
        end
        node_bank_write[b] = node_bank_write[b] || node_write[k][b];
      end

      leaf_walk[b] = i_leaf_read_next && i_leaf_read_bank == bank_t'(b);
      leaf_load[b] = (i_leaf_write || i_leaf_read) && i_load_bank == bank_t'(b);
      leaf_sweep[b] = i_scrub[b].leaf_read;
      leaf_inject[b] = inject_here && i_inject.bank == bank_t'(b) &&
          i_inject.memory == LEAF_MEMORY;
      leaf_command[b] = leaf_walk[b] || leaf_load[b] || leaf_sweep[b] || leaf_inject[b];
      leaf_write[b] = (leaf_load[b] && i_leaf_write) || (leaf_inject[b] && i_inject.write);
      if (leaf_walk[b]) begin
        leaf_address[b] = leaf_addr;
      end else if (leaf_load[b]) begin
        leaf_address[b] = i_leaf_addr;
      end else if (leaf_sweep[b]) begin
        leaf_address[b] = i_scrub[b].leaf_address;
      end else begin
        leaf_address[b] = i_inject.address;
      end
      leaf_bank_write[b] = leaf_write[b];
    end
  end

  // Keep each RAM's command for the port one cycle later
  logic [DEPTH-1:0][NUM_BANKS-1:0] node_walk_r;
  logic [DEPTH-1:0][NUM_BANKS-1:0] node_command_r;
  logic [DEPTH-1:0][NUM_BANKS-1:0] node_write_r;
  logic [DEPTH-1:0][NUM_BANKS-1:0][NODE_ADDR_W-1:0] node_address_r;
  logic [NUM_BANKS-1:0] leaf_walk_r;
  logic [NUM_BANKS-1:0] leaf_command_r;
  logic [NUM_BANKS-1:0] leaf_write_r;
  model_addr_t [NUM_BANKS-1:0] leaf_address_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      node_walk_r <= '0;
      node_command_r <= '0;
      node_write_r <= '0;
      leaf_walk_r <= '0;
      leaf_command_r <= '0;
      leaf_write_r <= '0;
    end else begin
      node_walk_r <= node_walk;
      node_command_r <= node_command;
      node_write_r <= node_write;
      leaf_walk_r <= leaf_walk;
      leaf_command_r <= leaf_command;
      leaf_write_r <= leaf_write;
    end
  end

  always_ff @(posedge i_clk) begin
    node_address_r <= node_address;
    leaf_address_r <= leaf_address;
  end

  // Read each RAM port, and find the writes that no command asked for
  logic [DEPTH-1:0][NUM_BANKS-1:0] node_enable;
  logic [DEPTH-1:0][NUM_BANKS-1:0] node_port_write;
  logic [DEPTH-1:0][NUM_BANKS-1:0][NODE_ADDR_W-1:0] node_port_address;
  logic [DEPTH-1:0][NUM_BANKS-1:0] node_writeback;
  logic [NUM_BANKS-1:0] node_writeback_any;
  logic [NUM_BANKS-1:0] leaf_enable;
  logic [NUM_BANKS-1:0] leaf_port_write;
  model_addr_t [NUM_BANKS-1:0] leaf_port_address;
  logic [NUM_BANKS-1:0] leaf_writeback;

  for (genvar k = 0; k < DEPTH; k++) begin : gen_node_port
    for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank
      assign node_enable[k][b] = u_lane.gen_level[k].gen_bank[b].ram_enable_r;
      assign node_port_write[k][b] = u_lane.gen_level[k].gen_bank[b].ram_enable_r &&
          u_lane.gen_level[k].gen_bank[b].ram_write_r;
      assign node_port_address[k][b] = NODE_ADDR_W'(u_lane.gen_level[k].gen_bank[b].ram_addr_r);
      assign node_writeback[k][b] = node_port_write[k][b] && !node_command_r[k][b];
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_leaf_port
    assign leaf_enable[b] = u_leaf.gen_bank[b].ram_enable_r;
    assign leaf_port_write[b] = u_leaf.gen_bank[b].ram_enable_r && u_leaf.gen_bank[b].ram_write_r;
    assign leaf_port_address[b] = u_leaf.gen_bank[b].ram_addr_r;
    assign leaf_writeback[b] = leaf_port_write[b] && !leaf_command_r[b];
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      node_writeback_any[b] = 1'b0;
      for (int k = 0; k < DEPTH; k++) begin
        node_writeback_any[b] = node_writeback_any[b] || node_writeback[k][b];
      end
    end
  end

  // Follow each sweep read to the word that its RAM returns two cycles later
  logic [NUM_BANKS-1:0] node_sweep1_r;
  logic [NUM_BANKS-1:0] node_sweep2_r;
  logic [NUM_BANKS-1:0] node_sweep3_r;
  logic [NUM_BANKS-1:0][LEVEL_W-1:0] node_level1_r;
  logic [NUM_BANKS-1:0][LEVEL_W-1:0] node_level2_r;
  logic [NUM_BANKS-1:0][LEVEL_W-1:0] node_level3_r;
  logic [NUM_BANKS-1:0][NODE_ADDR_W-1:0] node_read_address1_r;
  logic [NUM_BANKS-1:0][NODE_ADDR_W-1:0] node_read_address2_r;
  logic [NUM_BANKS-1:0][NODE_ADDR_W-1:0] node_read_address3_r;
  node_word_t [NUM_BANKS-1:0] node_returned;
  node_word_t [NUM_BANKS-1:0] node_word3_r;
  logic [NUM_BANKS-1:0] leaf_sweep1_r;
  logic [NUM_BANKS-1:0] leaf_sweep2_r;
  logic [NUM_BANKS-1:0] leaf_sweep3_r;
  model_addr_t [NUM_BANKS-1:0] leaf_read_address1_r;
  model_addr_t [NUM_BANKS-1:0] leaf_read_address2_r;
  model_addr_t [NUM_BANKS-1:0] leaf_read_address3_r;
  leaf_word_t [NUM_BANKS-1:0] leaf_returned;
  leaf_word_t [NUM_BANKS-1:0] leaf_word3_r;
  node_word_t [DEPTH-1:0][NUM_BANKS-1:0] node_ram_data;

  for (genvar k = 0; k < DEPTH; k++) begin : gen_node_data
    for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank
      assign node_ram_data[k][b] = u_lane.read_data[k][b];
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_leaf_data
    assign leaf_returned[b] = u_leaf.read_data[b];
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      node_returned[b] = node_ram_data[0][b];
      for (int k = 1; k < DEPTH; k++) begin
        if (node_level2_r[b] == LEVEL_W'(k)) begin
          node_returned[b] = node_ram_data[k][b];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      node_sweep1_r <= '0;
      node_sweep2_r <= '0;
      node_sweep3_r <= '0;
      leaf_sweep1_r <= '0;
      leaf_sweep2_r <= '0;
      leaf_sweep3_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        node_sweep1_r[b] <= i_scrub[b].node_read;
        leaf_sweep1_r[b] <= i_scrub[b].leaf_read;
      end
      node_sweep2_r <= node_sweep1_r;
      node_sweep3_r <= node_sweep2_r;
      leaf_sweep2_r <= leaf_sweep1_r;
      leaf_sweep3_r <= leaf_sweep2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      node_level1_r[b] <= i_scrub[b].node_level;
      node_read_address1_r[b] <= i_scrub[b].node_address;
      leaf_read_address1_r[b] <= i_scrub[b].leaf_address;
    end
    node_level2_r <= node_level1_r;
    node_level3_r <= node_level2_r;
    node_read_address2_r <= node_read_address1_r;
    node_read_address3_r <= node_read_address2_r;
    leaf_read_address2_r <= leaf_read_address1_r;
    leaf_read_address3_r <= leaf_read_address2_r;
    node_word3_r <= node_returned;
    leaf_word3_r <= leaf_returned;
  end

  // Decode the returned words: a CE gives the corrected word with new check bits
  logic [NUM_BANKS-1:0] node_take;
  logic [NUM_BANKS-1:0] leaf_take;
  node_entry_t [NUM_BANKS-1:0] node_new;
  leaf_entry_t [NUM_BANKS-1:0] leaf_new;
  ecc_data_t [NUM_BANKS-1:0] node_fixed;
  ecc_data_t [NUM_BANKS-1:0] leaf_fixed;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      node_take[b] = node_sweep3_r[b] &&
          is_corrected(ecc_data_t'(node_word3_r[b].data), node_word3_r[b].check, NODE_DATA_W);
      node_fixed[b] = corrected_data(ecc_data_t'(node_word3_r[b].data), node_word3_r[b].check,
                                     NODE_DATA_W);
      node_new[b].level = node_level3_r[b];
      node_new[b].address = node_read_address3_r[b];
      node_new[b].word = {check_bits(node_fixed[b]), node_fixed[b][NODE_DATA_W-1:0]};
      leaf_take[b] = leaf_sweep3_r[b] &&
          is_corrected(ecc_data_t'(unsigned'(leaf_word3_r[b].value)), leaf_word3_r[b].check,
                       LEAF_W);
      leaf_fixed[b] = corrected_data(ecc_data_t'(unsigned'(leaf_word3_r[b].value)),
                                     leaf_word3_r[b].check, LEAF_W);
      leaf_new[b].address = leaf_read_address3_r[b];
      leaf_new[b].word = {check_bits(leaf_fixed[b]), leaf_fixed[b][LEAF_W-1:0]};
    end
  end

  // Reference queues, oldest entry first
  // An entry leaves at the cycle of its write at the RAM port, one cycle after the lane's own
  // queue lets it go, so the pending entries are those behind a write-back in this cycle.
  node_entry_t [NUM_BANKS-1:0][WRITEBACK_DEPTH-1:0] node_queue_r;
  count_t [NUM_BANKS-1:0] node_count_r;
  leaf_entry_t [NUM_BANKS-1:0][WRITEBACK_DEPTH-1:0] leaf_queue_r;
  count_t [NUM_BANKS-1:0] leaf_count_r;
  count_t [NUM_BANKS-1:0] node_pending;
  count_t [NUM_BANKS-1:0] leaf_pending;
  node_entry_t [NUM_BANKS-1:0] node_head;
  leaf_entry_t [NUM_BANKS-1:0] leaf_head;
  logic [NUM_BANKS-1:0] node_room;
  logic [NUM_BANKS-1:0] leaf_room;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      node_pending[b] = node_count_r[b] - count_t'(node_writeback_any[b]);
      leaf_pending[b] = leaf_count_r[b] - count_t'(leaf_writeback[b]);
      node_head[b] = node_queue_r[b][node_writeback_any[b]];
      leaf_head[b] = leaf_queue_r[b][leaf_writeback[b]];
      node_room[b] = node_pending[b] < count_t'(WRITEBACK_DEPTH);
      leaf_room[b] = leaf_pending[b] < count_t'(WRITEBACK_DEPTH);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!i_rst_n || i_scrub[b].flush) begin
        node_count_r[b] <= '0;
        leaf_count_r[b] <= '0;
      end else begin
        node_count_r[b] <= node_pending[b] + count_t'(node_take[b] && node_room[b]);
        leaf_count_r[b] <= leaf_pending[b] + count_t'(leaf_take[b] && leaf_room[b]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (node_writeback_any[b]) begin
        for (int i = 0; i < WRITEBACK_DEPTH - 1; i++) begin
          node_queue_r[b][i] <= node_queue_r[b][i+1];
        end
      end
      if (node_take[b] && node_room[b]) begin
        node_queue_r[b][node_pending[b]] <= node_new[b];
      end
      if (leaf_writeback[b]) begin
        for (int i = 0; i < WRITEBACK_DEPTH - 1; i++) begin
          leaf_queue_r[b][i] <= leaf_queue_r[b][i+1];
        end
      end
      if (leaf_take[b] && leaf_room[b]) begin
        leaf_queue_r[b][leaf_pending[b]] <= leaf_new[b];
      end
    end
  end

  // Mark a flushed bank until a sweep read queues a new word
  logic [NUM_BANKS-1:0] node_flushed_r;
  logic [NUM_BANKS-1:0] leaf_flushed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      node_flushed_r <= '0;
      leaf_flushed_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (i_scrub[b].flush) begin
          node_flushed_r[b] <= 1'b1;
          leaf_flushed_r[b] <= 1'b1;
        end else begin
          if (node_take[b] && node_room[b]) begin
            node_flushed_r[b] <= 1'b0;
          end
          if (leaf_take[b] && leaf_room[b]) begin
            leaf_flushed_r[b] <= 1'b0;
          end
        end
      end
    end
  end

  // Expect the pending head in the next cycle when its RAM has no command now
  // A load or injection write to any RAM of the bank also holds it, because the bank's
  // write-data register carries that write.
  logic [NUM_BANKS-1:0] node_due;
  logic [NUM_BANKS-1:0] leaf_due;
  logic [NUM_BANKS-1:0] node_due_r;
  logic [NUM_BANKS-1:0] leaf_due_r;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      node_due[b] = 1'b0;
      for (int k = 0; k < DEPTH; k++) begin
        if (node_head[b].level == LEVEL_W'(k)) begin
          node_due[b] = !node_command[k][b];
        end
      end
      node_due[b] = node_due[b] && node_pending[b] != '0 && !i_scrub[b].flush &&
          !node_bank_write[b];
      leaf_due[b] = leaf_pending[b] != '0 && !leaf_command[b] && !i_scrub[b].flush &&
          !leaf_bank_write[b];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      node_due_r <= '0;
      leaf_due_r <= '0;
    end else begin
      node_due_r <= node_due;
      leaf_due_r <= leaf_due;
    end
  end

  // Whether a node address lies inside its level
  function automatic logic node_fits(input logic [LEVEL_W-1:0] level,
                                     input logic [NODE_ADDR_W-1:0] address);
    return 32'(level) < DEPTH && (32'(address) >> (SLOT_W + 32'(level))) == 0;
  endfunction

  // Position of the i-th queued entry in the lane's and the leaf's queue storage
  function automatic int slot_of(input int first, input int offset);
    return (first + offset >= WRITEBACK_DEPTH) ? first + offset - WRITEBACK_DEPTH : first + offset;
  endfunction

`ifdef FORMAL
  // Start in reset
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  reset_first_m :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // Environment: the engine and the scrubber keep each RAM to one command
  one_load_m :
  assume property (@(posedge i_clk) !(i_node_write && i_node_read) &&
                   !(i_leaf_write && i_leaf_read));

  load_level_m :
  assume property (@(posedge i_clk) !(i_node_write || i_node_read) ||
                   32'(i_node_level) < DEPTH);

  inject_one_m :
  assume property (@(posedge i_clk) !(i_inject.read && i_inject.write));

  // The load bank holds still into every load command
  bank_t load_bank_r;

  always_ff @(posedge i_clk) begin
    load_bank_r <= i_load_bank;
  end

  load_bank_m :
  assume property (@(posedge i_clk) init_r ||
                   !(i_node_write || i_node_read || i_leaf_write || i_leaf_read) ||
                   i_load_bank == load_bank_r);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank_environment
    sweep_level_m :
    assume property (@(posedge i_clk) !i_scrub[b].node_read ||
                     32'(i_scrub[b].node_level) < DEPTH);

    inject_alone_m :
    assume property (@(posedge i_clk) !(inject_here && i_inject.bank == bank_t'(b)) ||
                     (!i_scrub[b].node_read && !i_scrub[b].leaf_read &&
                      !((i_node_write || i_node_read || i_leaf_write || i_leaf_read) &&
                        i_load_bank == bank_t'(b))));

    leaf_walk_load_m :
    assume property (@(posedge i_clk) !(leaf_walk[b] && leaf_load[b]));

    leaf_scrub_m :
    assume property (@(posedge i_clk) !((leaf_sweep[b] || leaf_inject[b]) &&
                                        (leaf_walk[b] || leaf_load[b])));

    for (genvar k = 0; k < DEPTH; k++) begin : gen_level
      // Loads, sweeps and injections name words inside the level
      node_fits_m :
      assume property (@(posedge i_clk) !(node_load[k][b] || node_sweep[k][b] ||
                                          node_inject[k][b]) ||
                       (32'(node_address[k][b]) >> (SLOT_W + k)) == 0);

      node_walk_load_m :
      assume property (@(posedge i_clk) !(node_walk[k][b] && node_load[k][b]));

      node_scrub_m :
      assume property (@(posedge i_clk) !((node_sweep[k][b] || node_inject[k][b]) &&
                                          (node_walk[k][b] || node_load[k][b])));
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank
    for (genvar k = 0; k < DEPTH; k++) begin : gen_level
      // The port reads for the walk in the cycle after it asks
      node_walk_p :
      assert property (@(posedge i_clk) !i_rst_n || !node_walk_r[k][b] ||
                       (node_enable[k][b] && !node_port_write[k][b] &&
                        node_port_address[k][b] == node_address_r[k][b]));

      // Loads, sweep reads and injections also get the port when they ask
      node_command_p :
      assert property (@(posedge i_clk) !i_rst_n || !node_command_r[k][b] ||
                       (node_enable[k][b] && node_port_write[k][b] == node_write_r[k][b] &&
                        node_port_address[k][b] == node_address_r[k][b]));

      // The port is idle unless a command or a write-back uses it
      node_idle_p :
      assert property (@(posedge i_clk) !i_rst_n || !node_enable[k][b] ||
                       node_command_r[k][b] || node_port_write[k][b]);

      // A write-back writes the oldest queued CE, corrected and encoded, at its level and
      // address
      node_writeback_p :
      assert property (@(posedge i_clk) !i_rst_n || !node_writeback[k][b] ||
                       (node_count_r[b] != '0 && node_queue_r[b][0].level == LEVEL_W'(k) &&
                        node_port_address[k][b] == node_queue_r[b][0].address &&
                        u_lane.gen_level[k].gen_bank[b].ram_write_data ==
                        node_queue_r[b][0].word));
    end

    leaf_walk_p :
    assert property (@(posedge i_clk) !i_rst_n || !leaf_walk_r[b] ||
                     (leaf_enable[b] && !leaf_port_write[b] &&
                      leaf_port_address[b] == leaf_address_r[b]));

    leaf_command_p :
    assert property (@(posedge i_clk) !i_rst_n || !leaf_command_r[b] ||
                     (leaf_enable[b] && leaf_port_write[b] == leaf_write_r[b] &&
                      leaf_port_address[b] == leaf_address_r[b]));

    leaf_idle_p :
    assert property (@(posedge i_clk) !i_rst_n || !leaf_enable[b] || leaf_command_r[b] ||
                     leaf_port_write[b]);

    leaf_writeback_p :
    assert property (@(posedge i_clk) !i_rst_n || !leaf_writeback[b] ||
                     (leaf_count_r[b] != '0 &&
                      leaf_port_address[b] == leaf_queue_r[b][0].address &&
                      u_leaf.write_data_r[b] == leaf_queue_r[b][0].word));

    // A flush leaves no write-back of the bank until a later sweep read queues one
    node_flush_p :
    assert property (@(posedge i_clk) !i_rst_n || !node_flushed_r[b] || !node_writeback_any[b]);

    leaf_flush_p :
    assert property (@(posedge i_clk) !i_rst_n || !leaf_flushed_r[b] || !leaf_writeback[b]);

    // The head goes out in the first cycle that its RAM and the bank's write data are free
    node_progress_p :
    assert property (@(posedge i_clk) !i_rst_n || !node_due_r[b] || node_writeback_any[b]);

    leaf_progress_p :
    assert property (@(posedge i_clk) !i_rst_n || !leaf_due_r[b] || leaf_writeback[b]);

    // Strengthen the induction: the units' queues hold the pending reference entries
    node_count_s :
    assert property (@(posedge i_clk) !i_rst_n ||
                     (u_lane.gen_scrub[b].u_queue.count_r == node_pending[b] &&
                      node_count_r[b] <= count_t'(WRITEBACK_DEPTH) &&
                      32'(u_lane.gen_scrub[b].u_queue.write_addr_r) ==
                      slot_of(32'(u_lane.gen_scrub[b].u_queue.read_addr_r),
                              32'(u_lane.gen_scrub[b].u_queue.count_r)) &&
                      32'(u_lane.gen_scrub[b].u_queue.read_addr_r) < WRITEBACK_DEPTH &&
                      (!node_flushed_r[b] || node_count_r[b] == '0)));

    leaf_count_s :
    assert property (@(posedge i_clk) !i_rst_n ||
                     (u_leaf.gen_bank[b].u_queue.count_r == leaf_pending[b] &&
                      leaf_count_r[b] <= count_t'(WRITEBACK_DEPTH) &&
                      32'(u_leaf.gen_bank[b].u_queue.write_addr_r) ==
                      slot_of(32'(u_leaf.gen_bank[b].u_queue.read_addr_r),
                              32'(u_leaf.gen_bank[b].u_queue.count_r)) &&
                      32'(u_leaf.gen_bank[b].u_queue.read_addr_r) < WRITEBACK_DEPTH &&
                      (!leaf_flushed_r[b] || leaf_count_r[b] == '0)));

    // The units' sweep pipelines hold the reads that the wrapper follows
    node_pipe_s :
    assert property (@(posedge i_clk) !i_rst_n ||
                     (u_lane.gen_scrub[b].sweep0_r == node_sweep1_r[b] &&
                      u_lane.gen_scrub[b].sweep1_r == node_sweep2_r[b] &&
                      u_lane.gen_scrub[b].sweep2_r == node_sweep3_r[b] &&
                      (!node_sweep1_r[b] ||
                       (node_fits(node_level1_r[b], node_read_address1_r[b]) &&
                        u_lane.gen_scrub[b].level0_r == node_level1_r[b] &&
                        u_lane.gen_scrub[b].address0_r == node_read_address1_r[b])) &&
                      (!node_sweep2_r[b] ||
                       (node_fits(node_level2_r[b], node_read_address2_r[b]) &&
                        u_lane.gen_scrub[b].level1_r == node_level2_r[b] &&
                        u_lane.gen_scrub[b].address1_r == node_read_address2_r[b])) &&
                      (!node_sweep3_r[b] ||
                       (node_fits(node_level3_r[b], node_read_address3_r[b]) &&
                        u_lane.gen_scrub[b].level2_r == node_level3_r[b] &&
                        u_lane.gen_scrub[b].address2_r == node_read_address3_r[b] &&
                        u_lane.scrub_word2_r[b] == node_word3_r[b] &&
                        u_lane.gen_scrub[b].syndrome2_r ==
                        (node_word3_r[b].check ^ check_bits(ecc_data_t'(node_word3_r[b].data)))))));

    leaf_pipe_s :
    assert property (@(posedge i_clk) !i_rst_n ||
                     (u_leaf.gen_bank[b].sweep0_r == leaf_sweep1_r[b] &&
                      u_leaf.gen_bank[b].sweep1_r == leaf_sweep2_r[b] &&
                      u_leaf.gen_bank[b].sweep2_r == leaf_sweep3_r[b] &&
                      (!leaf_sweep1_r[b] ||
                       u_leaf.gen_bank[b].address0_r == leaf_read_address1_r[b]) &&
                      (!leaf_sweep2_r[b] ||
                       u_leaf.gen_bank[b].address1_r == leaf_read_address2_r[b]) &&
                      (!leaf_sweep3_r[b] ||
                       (u_leaf.gen_bank[b].address2_r == leaf_read_address3_r[b] &&
                        u_leaf.scrub_word2_r[b] == leaf_word3_r[b] &&
                        u_leaf.gen_bank[b].scrub_syndrome2_r ==
                        (leaf_word3_r[b].check ^
                         check_bits(ecc_data_t'(unsigned'(leaf_word3_r[b].value))))))));

    for (genvar i = 0; i < WRITEBACK_DEPTH; i++) begin : gen_entry
      node_fits_s :
      assert property (@(posedge i_clk) !i_rst_n || 32'(node_count_r[b]) <= i ||
                       node_fits(node_queue_r[b][i].level, node_queue_r[b][i].address));

      node_entry_s :
      assert property (@(posedge i_clk) !i_rst_n || 32'(node_pending[b]) <= i ||
                       node_entry_t'(u_lane.gen_scrub[b].u_queue.u_formal_view.flat[
                           slot_of(32'(u_lane.gen_scrub[b].u_queue.read_addr_r), i) *
                           $bits(node_entry_t)+:$bits(node_entry_t)]) ==
                       node_queue_r[b][32'(node_writeback_any[b]) + i]);

      leaf_entry_s :
      assert property (@(posedge i_clk) !i_rst_n || 32'(leaf_pending[b]) <= i ||
                       leaf_entry_t'(u_leaf.gen_bank[b].u_queue.u_formal_view.flat[
                           slot_of(32'(u_leaf.gen_bank[b].u_queue.read_addr_r), i) *
                           $bits(leaf_entry_t)+:$bits(leaf_entry_t)]) ==
                       leaf_queue_r[b][32'(leaf_writeback[b]) + i]);
    end
  end

  // Tie each queue's head select copies to its read pointer
  // The name matches none of the task patterns, so every task keeps it, as every task keeps
  // the head word checks of both queues.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_queue
    if (NODE_SELECTS > 1 && LEAF_SELECTS > 1) begin : gen_select
      queue_select_s :
      assert property (@(posedge i_clk) !i_rst_n ||
                       (u_lane.gen_scrub[b].u_queue.gen_head.u_head.select_r ==
                        {NODE_SELECTS{u_lane.gen_scrub[b].u_queue.read_addr_r}} &&
                        u_leaf.gen_bank[b].u_queue.gen_head.u_head.select_r ==
                        {LEAF_SELECTS{u_leaf.gen_bank[b].u_queue.read_addr_r}}));
    end
  end

  // Reachability of the checked events
  node_writeback_c :
  cover property (@(posedge i_clk) i_rst_n && node_writeback_any[0] && node_writeback[6][1]);

  leaf_writeback_c :
  cover property (@(posedge i_clk) i_rst_n && leaf_writeback[0] &&
                  leaf_count_r[0] == count_t'(WRITEBACK_DEPTH));

  node_full_c :
  cover property (@(posedge i_clk) i_rst_n && node_take[1] && !node_room[1]);

  leaf_full_c :
  cover property (@(posedge i_clk) i_rst_n && leaf_take[1] && !leaf_room[1]);

  walk_held_c :
  cover property (@(posedge i_clk) i_rst_n && leaf_walk[0] && leaf_pending[0] != '0 &&
                  !leaf_writeback[0]);

  flush_drop_c :
  cover property (@(posedge i_clk) i_rst_n && i_scrub[0].flush &&
                  node_pending[0] == count_t'(WRITEBACK_DEPTH) && leaf_pending[0] != '0);
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank
    for (genvar k = 0; k < DEPTH; k++) begin : gen_level
      node_walk_p :
      assert property (node_walk_r[k][b] |->
                       node_enable[k][b] && !node_port_write[k][b] &&
                       node_port_address[k][b] == node_address_r[k][b])
      else $error("oph_formal_writeback: walk read of level %0d bank %0d displaced", k, b);

      node_command_p :
      assert property (node_command_r[k][b] |->
                       node_enable[k][b] && node_port_write[k][b] == node_write_r[k][b] &&
                       node_port_address[k][b] == node_address_r[k][b])
      else $error("oph_formal_writeback: command on level %0d bank %0d displaced", k, b);

      node_idle_p :
      assert property (node_enable[k][b] |-> node_command_r[k][b] || node_port_write[k][b])
      else $error("oph_formal_writeback: level %0d bank %0d read with no command", k, b);

      node_writeback_p :
      assert property (node_writeback[k][b] |->
                       node_count_r[b] != '0 && node_queue_r[b][0].level == LEVEL_W'(k) &&
                       node_port_address[k][b] == node_queue_r[b][0].address &&
                       u_lane.write_data_r[b] == node_queue_r[b][0].word)
      else
        $error(
          "oph_formal_writeback: write-back to level %0d bank %0d address %0d is no queued CE",
          k,
          b,
          node_port_address[k][b]
        );
    end

    leaf_walk_p :
    assert property (leaf_walk_r[b] |->
                     leaf_enable[b] && !leaf_port_write[b] &&
                     leaf_port_address[b] == leaf_address_r[b])
    else $error("oph_formal_writeback: leaf walk read of bank %0d displaced", b);

    leaf_command_p :
    assert property (leaf_command_r[b] |->
                     leaf_enable[b] && leaf_port_write[b] == leaf_write_r[b] &&
                     leaf_port_address[b] == leaf_address_r[b])
    else $error("oph_formal_writeback: leaf command on bank %0d displaced", b);

    leaf_idle_p :
    assert property (leaf_enable[b] |-> leaf_command_r[b] || leaf_port_write[b])
    else $error("oph_formal_writeback: leaf bank %0d read with no command", b);

    leaf_writeback_p :
    assert property (leaf_writeback[b] |->
                     leaf_count_r[b] != '0 &&
                     leaf_port_address[b] == leaf_queue_r[b][0].address &&
                     u_leaf.write_data_r[b] == leaf_queue_r[b][0].word)
    else
      $error(
        "oph_formal_writeback: leaf write-back to bank %0d address %0d is no queued CE",
        b,
        leaf_port_address[b]
      );

    node_flush_p :
    assert property (node_flushed_r[b] |-> !node_writeback_any[b])
    else $error("oph_formal_writeback: node write-back of bank %0d after its flush", b);

    leaf_flush_p :
    assert property (leaf_flushed_r[b] |-> !leaf_writeback[b])
    else $error("oph_formal_writeback: leaf write-back of bank %0d after its flush", b);

    node_progress_p :
    assert property (node_due_r[b] |-> node_writeback_any[b])
    else $error("oph_formal_writeback: node write-back of bank %0d held on a free RAM", b);

    leaf_progress_p :
    assert property (leaf_due_r[b] |-> leaf_writeback[b])
    else $error("oph_formal_writeback: leaf write-back of bank %0d held on a free RAM", b);
  end
`endif

endmodule
