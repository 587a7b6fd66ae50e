// Lane and tree model for the scrubber bench

module oph_tb_scrub_lanes
  import oph_pkg::*;
#(
    parameter int NUM_LANES = NUM_LANES_REDUCED,
    parameter int ENGINE_ID = 0,
    parameter int FANOUT_STAGES = 3,
    parameter int GATHER_STAGES = 3,
    parameter int BUSY_STAGES = 4
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  scrub_command_t  [NUM_BANKS-1:0] i_command,
    input  inject_command_t                 i_inject,
    input  memory_mask_t    [NUM_BANKS-1:0] i_walk_busy,
    output scrub_finding_t  [NUM_BANKS-1:0] o_finding,
    output scrub_report_t   [NUM_BANKS-1:0] o_named,
    output logic            [NUM_BANKS-1:0] o_writeback_busy
);

  localparam int RING_W = 6;
  localparam int RING = 1 << RING_W;
  // A command at the scrubber in cycle t is at the RAM port in t + PORT_DELAY
  localparam int PORT_DELAY = FANOUT_STAGES + 1;
  // A read at the port in cycle p is checked at the lane outputs in p + CHECK_DELAY
  localparam int CHECK_DELAY = SCRUB_LANE_LATENCY - 1;
  localparam int NODE_PART = 0;
  localparam int LEAF_PART = 1;

  typedef logic [NODE_W-1:0] word_t;
  typedef logic [RING_W-1:0] slot_t;

  typedef struct {
    bit          valid;
    int          writes;
    memory_t     memory;
    model_addr_t address;
    word_t       word;
    ecc_status_e status;
    ecc_check_t  syndrome;
  } part_read_t;

  typedef struct {
    memory_t     memory;
    model_addr_t address;
    int          writes;
    word_t       repaired;
  } queue_entry_t;

  // Stored words differ from their clean value by these flips. A planted upset is no write,
  // so only the lanes' own writes are counted when their order is checked.
  word_t                           flips             [int];
  int                              writes_to         [int];

  // Engine pipelines, indexed by cycle
  scrub_command_t  [NUM_BANKS-1:0] command_ring      [     RING];
  inject_command_t                 inject_ring       [     RING];
  memory_mask_t    [NUM_BANKS-1:0] walk_ring         [     RING];
  part_read_t                      reads             [     RING] [NUM_BANKS][NUM_LANES][2];
  scrub_finding_t  [NUM_BANKS-1:0] finding_ring      [     RING];
  scrub_report_t   [NUM_BANKS-1:0] named_ring        [     RING];
  logic            [NUM_BANKS-1:0] busy_ring         [     RING];

  // Lane state
  queue_entry_t                    queues            [NUM_LANES] [NUM_BANKS][        2][$];
  word_t                           inject_register   [NUM_LANES];
  bit                              inject_loaded     [NUM_LANES];
  int                              inject_read_writes[NUM_LANES];
  longint                          inject_read_port  [NUM_LANES];
  int                              inject_key        [NUM_LANES];
  longint                          cycle;

  // Statistics and faults for the bench
  int                              writebacks;
  int                              dropped;
  int                              flushed;
  int                              injection_writes;
  int                              faults;

  // Words and the code
  function automatic int word_key(input int lane, input int bank, input memory_t memory,
                                  input model_addr_t address);
    return ((lane * NUM_BANKS + bank) * NUM_MEMORIES + int'(memory)) * LEAF_WORDS + int'(address);
  endfunction

  function automatic bit is_leaf(input memory_t memory);
    return memory == memory_t'(MEMORY_LEAF);
  endfunction

  function automatic int data_width(input memory_t memory);
    return is_leaf(memory) ? LEAF_W : NODE_DATA_W;
  endfunction

  function automatic word_t width_mask(input memory_t memory);
    return is_leaf(memory) ? word_t'({LEAF_WORD_W{1'b1}}) : '1;
  endfunction

  function automatic word_t pack_word(input memory_t memory, input ecc_data_t data);
    if (is_leaf(memory)) begin
      return word_t'({ecc_encode(ecc_data_t'(data[LEAF_W-1:0])), data[LEAF_W-1:0]});
    end
    return {ecc_encode(data), data};
  endfunction

  function automatic ecc_data_t word_data(input memory_t memory, input word_t word);
    if (is_leaf(memory)) return ecc_data_t'(word[LEAF_W-1:0]);
    return word[NODE_DATA_W-1:0];
  endfunction

  function automatic ecc_check_t word_check(input memory_t memory, input word_t word);
    if (is_leaf(memory)) return word[LEAF_W+:ECC_CHECK_W];
    return word[NODE_DATA_W+:ECC_CHECK_W];
  endfunction

  function automatic word_t clean_word(input int key, input memory_t memory);
    logic [31:0] hash;
    hash = 32'(key) * 32'h9E37_79B1;
    hash = hash ^ (hash >> 15);
    return pack_word(memory, ecc_data_t'(hash));
  endfunction

  function automatic int writes_of(input int key);
    return writes_to.exists(key) ? writes_to[key] : 0;
  endfunction

  function automatic word_t flip_of(input int key);
    return flips.exists(key) ? flips[key] : '0;
  endfunction

  function automatic word_t stored_word(input int lane, input int bank, input memory_t memory,
                                        input model_addr_t address);
    int key;
    key = word_key(lane, bank, memory, address);
    return clean_word(key, memory) ^ flip_of(key);
  endfunction

  function automatic void store_word(input int lane, input int bank, input memory_t memory,
                                     input model_addr_t address, input word_t word);
    int key;
    word_t flip;
    key = word_key(lane, bank, memory, address);
    flip = (word ^ clean_word(key, memory)) & width_mask(memory);
    writes_to[key] = writes_of(key) + 1;
    if (flip == '0) flips.delete(key);
    else flips[key] = flip;
  endfunction

  function automatic ecc_check_t word_syndrome(input memory_t memory, input word_t word);
    return ecc_syndrome(word_data(memory, word), word_check(memory, word));
  endfunction

  // Plant and read back a word's flips from the tests
  function automatic void plant(input int lane, input int bank, input memory_t memory,
                                input model_addr_t address, input word_t flip);
    int key;
    key = word_key(lane, bank, memory, address);
    flips[key] = flip & width_mask(memory);
    if (flips[key] == '0) flips.delete(key);
  endfunction

  function automatic word_t flips_at(input int lane, input int bank, input memory_t memory,
                                     input model_addr_t address);
    return flip_of(word_key(lane, bank, memory, address));
  endfunction

  function automatic ecc_status_e status_at(input int lane, input int bank, input memory_t memory,
                                            input model_addr_t address);
    return ecc_classify(word_syndrome(memory, stored_word(lane, bank, memory, address)),
                        data_width(memory));
  endfunction

  function automatic int queued(input int bank);
    int total;
    total = 0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int part = 0; part < 2; part++) total += queues[lane][bank][part].size();
    end
    return total;
  endfunction

  function automatic slot_t ring_slot(input longint at);
    return at[RING_W-1:0];
  endfunction

  function automatic void fault(input string message);
    faults++;
    $error("[%0d] lanes: %s", cycle, message);
  endfunction

  // Read one part of a sweep command at the port
  function automatic part_read_t read_part(input int lane, input int bank, input memory_t memory,
                                           input model_addr_t address);
    part_read_t part;
    part.valid = 1;
    part.memory = memory;
    part.address = address;
    part.word = stored_word(lane, bank, memory, address);
    part.writes = writes_of(word_key(lane, bank, memory, address));
    part.syndrome = word_syndrome(memory, part.word);
    part.status = ecc_classify(part.syndrome, data_width(memory));
    return part;
  endfunction

  // Whether the port of one RAM of a lane carries a walk or scrub command in this cycle
  function automatic bit port_taken(input slot_t slot, input int lane, input int bank,
                                    input memory_t memory);
    scrub_command_t  command;
    inject_command_t inject;
    command = command_ring[slot][bank];
    inject  = inject_ring[slot];
    if (walk_ring[slot][bank][memory]) return 1;
    if (command.leaf_read && is_leaf(memory)) return 1;
    if (command.node_read && !is_leaf(memory) && command.node_level == memory) return 1;
    return (inject.read || inject.write) && int'(inject.lane) == lane && int'(inject.bank) == bank
        && inject.memory == memory;
  endfunction

  // Check the commands at the port and carry out reads, injections and write-backs
  task automatic port_cycle(input longint port);
    slot_t slot;
    slot_t result_slot;
    scrub_command_t command;
    inject_command_t inject;
    int target;
    slot = ring_slot(port - PORT_DELAY);
    result_slot = ring_slot(port + CHECK_DELAY);
    inject = inject_ring[slot];
    target = int'(inject.lane);

    // Sweep reads
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      command = command_ring[slot][bank];
      if (command.node_read && walk_ring[slot][bank][command.node_level]) begin
        fault($sformatf("bank %0d node read meets the walk at level %0d", bank, command.node_level
              ));
      end
      if (command.leaf_read && walk_ring[slot][bank][MEMORY_LEAF]) begin
        fault($sformatf("bank %0d leaf read meets the walk", bank));
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        reads[result_slot][bank][lane][NODE_PART].valid = 0;
        reads[result_slot][bank][lane][LEAF_PART].valid = 0;
        if (command.node_read) begin
          reads[result_slot][bank][lane][NODE_PART] = read_part(
              lane, bank, memory_t'(command.node_level), model_addr_t'(command.node_address));
        end
        if (command.leaf_read) begin
          reads[result_slot][bank][lane][LEAF_PART] =
              read_part(lane, bank, memory_t'(MEMORY_LEAF), command.leaf_address);
        end
      end
    end

    // Injection read and write in the named lane
    if ((inject.read || inject.write) && walk_ring[slot][inject.bank][inject.memory]) begin
      fault("injection meets the walk");
    end
    if (inject.read && target < NUM_LANES) begin
      inject_register[target] =
          (stored_word(target, int'(inject.bank), inject.memory, inject.address) ^ inject.flip) &
          width_mask(inject.memory);
      inject_loaded[target] = 1;
      inject_read_port[target] = port;
      inject_key[target] = word_key(target, int'(inject.bank), inject.memory, inject.address);
      inject_read_writes[target] = writes_of(inject_key[target]);
    end
    if (inject.write && target < NUM_LANES) begin
      if (!inject_loaded[target]) begin
        fault("injection write with no read");
      end else begin
        if (port < inject_read_port[target] + SCRUB_LANE_LATENCY) begin
          fault($sformatf(
                "injection write %0d cycles after its read", port - inject_read_port[target]));
        end
        if (word_key(
                target, int'(inject.bank), inject.memory, inject.address
            ) != inject_key[target]) begin
          fault("injection write to another word than its read");
        end
        if (writes_of(inject_key[target]) != inject_read_writes[target]) begin
          fault("word written between the injection read and write");
        end
        store_word(target, int'(inject.bank), inject.memory, inject.address,
                   inject_register[target]);
        injection_writes++;
      end
      inject_loaded[target] = 0;
    end

    // Write-back of each queue head whose RAM is free
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int part = 0; part < 2; part++) begin
          queue_entry_t entry;
          if (queues[lane][bank][part].size() == 0) continue;
          entry = queues[lane][bank][part][0];
          if (port_taken(slot, lane, bank, entry.memory)) continue;
          if (writes_of(word_key(lane, bank, entry.memory, entry.address)) != entry.writes) begin
            fault($sformatf(
                  "write-back to lane %0d bank %0d memory %0d address %0d over a newer word",
                  lane,
                  bank,
                  entry.memory,
                  entry.address
                  ));
          end
          store_word(lane, bank, entry.memory, entry.address, entry.repaired);
          void'(queues[lane][bank][part].pop_front());
          writebacks++;
        end
      end
    end
  endtask

  // Check results at the lane outputs, queue write-backs and reduce the findings
  task automatic check_cycle(input longint check);
    slot_t slot;
    slot_t finding_slot;
    slot = ring_slot(check);
    finding_slot = ring_slot(check + GATHER_STAGES);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      scrub_finding_t finding;
      scrub_report_t named;
      bit first_found;
      finding = '0;
      named = '0;
      first_found = 0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int part = 0; part < 2; part++) begin
          part_read_t read;
          read = reads[slot][bank][lane][part];
          if (!read.valid || read.status == ECC_CLEAN) continue;
          finding.corrected |= (read.status == ECC_CORRECTED);
          finding.uncorrectable |= (read.status == ECC_UNCORRECTABLE);
          if (!first_found) begin
            first_found = 1;
            finding.lane = lane_index_t'(lane);
            finding.leaf = (part == LEAF_PART);
            finding.first_uncorrectable = (read.status == ECC_UNCORRECTABLE);
            finding.syndrome = read.syndrome;
            named.engine = ENGINE_ID[0];
            named.bank = bank_t'(bank);
            named.lane = lane_index_t'(lane);
            named.memory = read.memory;
            named.address = read.address;
            named.syndrome = read.syndrome;
            named.uncorrectable = (read.status == ECC_UNCORRECTABLE);
          end
          if (read.status == ECC_CORRECTED) begin
            queue_entry_t entry;
            ecc_data_t data;
            if (queues[lane][bank][part].size() >= WRITEBACK_DEPTH) begin
              dropped++;
              continue;
            end
            data = word_data(read.memory, read.word) ^
                ecc_flip_mask(read.syndrome, data_width(read.memory));
            entry.memory = read.memory;
            entry.address = read.address;
            entry.writes = read.writes;
            entry.repaired = pack_word(read.memory, data);
            queues[lane][bank][part].push_back(entry);
          end
        end
        reads[slot][bank][lane][NODE_PART].valid = 0;
        reads[slot][bank][lane][LEAF_PART].valid = 0;
      end
      finding_ring[finding_slot][bank] = finding;
      named_ring[finding_slot][bank]   = named;
    end
  endtask

  // Empty both queues of a bank on a flush at the lane inputs
  task automatic flush_cycle(input longint at_lanes);
    slot_t slot;
    slot = ring_slot(at_lanes - FANOUT_STAGES);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (!command_ring[slot][bank].flush) continue;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int part = 0; part < 2; part++) begin
          flushed += queues[lane][bank][part].size();
          queues[lane][bank][part].delete();
        end
      end
    end
  endtask

  task automatic clear_pipelines();
    for (int slot = 0; slot < RING; slot++) begin
      command_ring[slot] = '0;
      inject_ring[slot] = '0;
      walk_ring[slot] = '0;
      finding_ring[slot] = '0;
      named_ring[slot] = '0;
      busy_ring[slot] = '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          reads[slot][bank][lane][NODE_PART].valid = 0;
          reads[slot][bank][lane][LEAF_PART].valid = 0;
        end
      end
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      inject_loaded[lane] = 0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int part = 0; part < 2; part++) queues[lane][bank][part].delete();
      end
    end
  endtask

  initial begin
    writebacks = 0;
    dropped = 0;
    flushed = 0;
    injection_writes = 0;
    faults = 0;
    cycle = 0;
    clear_pipelines();
    o_finding = '0;
    o_named = '0;
    o_writeback_busy = '0;
  end

  // Step the engine once per cycle, on the values of the cycle that ends at this edge
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_pipelines();
      o_finding <= '0;
      o_named <= '0;
      o_writeback_busy <= '0;
    end else begin
      slot_t slot;
      logic [NUM_BANKS-1:0] busy;
      slot = ring_slot(cycle);
      command_ring[slot] = i_command;
      inject_ring[slot] = i_inject;
      walk_ring[slot] = i_walk_busy;
      flush_cycle(cycle);
      port_cycle(cycle);
      check_cycle(cycle);
      for (int bank = 0; bank < NUM_BANKS; bank++) busy[bank] = (queued(bank) != 0);
      busy_ring[ring_slot(cycle+BUSY_STAGES)] = busy;

      // Drive the next cycle's inputs of the scrubber and retire the old ring entries
      slot = ring_slot(cycle + 1);
      o_finding <= finding_ring[slot];
      o_named <= named_ring[slot];
      o_writeback_busy <= busy_ring[slot];
      finding_ring[slot] = '0;
      named_ring[slot] = '0;
      busy_ring[slot] = '0;
    end
    cycle++;
  end

endmodule
