// Swap traffic tests

  // -------------------------------------------------------------------------
  // Registers of the model banks

  localparam int SWAP_POLL_CYCLES = 16;
  localparam int SWAP_TIMEOUT = 200000;

  import "DPI-C" function int oph_bank_reg_at(
    input string name,
    input int bank,
    input int i,
    input int j
  );

  // BANK_VALID bits of STATUS in register position
  function automatic logic [31:0] bank_valid_bits(input logic [NUM_BANKS-1:0] valid);
    logic [31:0] mask;
    logic [31:0] value;
    mask  = field("STATUS.BANK_VALID");
    value = 32'(valid);
    while (!mask[0]) begin
      mask >>= 1;
      value <<= 1;
    end
    return value;
  endfunction

  function automatic logic [CSR_ADDR_W-1:0] bank_reg_address(input string name, input int bank,
                                                             input int i, input int j = -1);
    int value;
    value = oph_bank_reg_at(name, bank, i, (j < 0) ? 0 : j);
    if (value < 0) $fatal(1, "tb: bank register %s is not in the header table", name);
    return CSR_ADDR_W'(value);
  endfunction

  task automatic bank_reg_write(input string name, input int bank, input logic [31:0] data,
                                input int i, input int j = -1, input longint launch = -1);
    logic [1:0] response;
    u_host.write(bank_reg_address(name, bank, i, j), data, 4'hF, response, last_bvalid, launch);
    if (response !== RESP_OKAY) begin
      fail($sformatf("write of bank %0d %s[%0d][%0d] answered %0d", bank, name, i, j, response));
    end
  endtask

  task automatic bank_reg_expect(input string name, input int bank, input logic [31:0] value,
                                 input int i, input int j = -1);
    logic [31:0] data;
    logic [ 1:0] response;
    u_host.read(bank_reg_address(name, bank, i, j), data, response, last_rvalid);
    if (response !== RESP_OKAY || data !== value) begin
      fail($sformatf(
           "bank %0d %s[%0d][%0d] reads 0x%08h response %0d, expected 0x%08h",
           bank,
           name,
           i,
           j,
           data,
           response,
           value
           ));
    end
  endtask

  task automatic read_next_seq(output longint value);
    logic [31:0] data;
    reg_read("NEXT_SEQ", data);
    value = longint'(data);
  endtask

  // -------------------------------------------------------------------------
  // Recipes

  typedef struct {
    logic [31:0] class_en[NUM_REGIONS];
    logic [31:0] code[NUM_REGIONS];
    logic [31:0] thresh[NUM_REGIONS][NUM_CLASSES];
  } recipe_t;

  task automatic read_recipe(input int config_index, output recipe_t recipe);
    int file;
    int count;
    string path;
    longint value;
    path = $sformatf("%s/config_%0d.txt", directory, config_index);
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "tb: cannot open %s", path);
    count = 0;
    for (int r = 0; r < NUM_REGIONS; r++) count += $fscanf(file, "%h", recipe.class_en[r]);
    for (int r = 0; r < NUM_REGIONS; r++) count += $fscanf(file, "%h", recipe.code[r]);
    for (int r = 0; r < NUM_REGIONS; r++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        count += $fscanf(file, "%d", value);
        recipe.thresh[r][c] = 32'(value);
      end
    end
    $fclose(file);
    if (count != 2 * NUM_REGIONS + NUM_REGIONS * NUM_CLASSES) $fatal(1, "tb: %s is short", path);
  endtask

  // BVALID cycles of the last write_recipe, in write order
  longint recipe_bvalid[$];

  // Write every decision register of a bank; the first write is launched at a cycle when given
  task automatic write_recipe(input recipe_t recipe, input int bank, input longint launch,
                              output longint first_bvalid);
    recipe_bvalid.delete();
    for (int r = 0; r < NUM_REGIONS; r++) begin
      bank_reg_write("CLASS_EN", bank, recipe.class_en[r], r, -1, (r == 0) ? launch : -1);
      recipe_bvalid.push_back(last_bvalid);
      bank_reg_write("CODE", bank, recipe.code[r], r);
      recipe_bvalid.push_back(last_bvalid);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        bank_reg_write("THRESH", bank, recipe.thresh[r][c] & field("THRESH.VALUE"), r, c);
        recipe_bvalid.push_back(last_bvalid);
      end
    end
    first_bvalid = recipe_bvalid[0];
  endtask

  // Read back every decision register of a bank, thresholds sign-extended
  task automatic expect_recipe(input recipe_t recipe, input int bank);
    for (int r = 0; r < NUM_REGIONS; r++) begin
      bank_reg_expect("CLASS_EN", bank, recipe.class_en[r], r);
      bank_reg_expect("CODE", bank, recipe.code[r], r);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        bank_reg_expect("THRESH", bank, recipe.thresh[r][c], r, c);
      end
    end
  endtask

  task automatic program_bank_config(input int config_index, input int bank);
    recipe_t recipe;
    longint unused_cycle;
    read_recipe(config_index, recipe);
    write_recipe(recipe, bank, -1, unused_cycle);
    expect_recipe(recipe, bank);
    $display("tb: configuration %0d written to bank %0d", config_index, bank);
  endtask

  // -------------------------------------------------------------------------
  // Background loads

  task automatic load_address(input int image);
    longint base;
    base = mf($sformatf("image_%0d_base", image));
    u_dram.set_window(base, mf($sformatf("image_%0d_beats", image)) * 16);
    reg_write("LOAD_ADDR_LO", 32'(base));
    reg_write("LOAD_ADDR_HI", 32'(base >> 32));
  endtask

  // A background load leaves the ingest open, so no closure is noted
  task automatic background_load_start(input int image, output longint bvalid_cycle,
                                       input longint launch = -1);
    load_address(image);
    reg_write("LOAD_CTRL", field("LOAD_CTRL.SHADOW"), -1, -1, launch);
    bvalid_cycle = last_bvalid;
    loads++;
    $display("tb: background load of image %0d started, BVALID at cycle %0d", image, bvalid_cycle);
  endtask

  // Wait for the end of a background load and check that only its target bank changed
  task automatic background_load_wait(input int image, input int error_code,
                                      output longint irq_cycle, input int target_bank);
    logic [31:0] data;
    logic [31:0] cycles;
    longint waited;
    waited = 0;
    while (irq !== 1'b1 && waited < LOAD_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    irq_cycle = cycle;
    if (waited >= LOAD_TIMEOUT) begin
      fail($sformatf(
           "background load of image %0d did not end within %0d cycles", image, LOAD_TIMEOUT));
      return;
    end
    if (!u_dram.idle() || dram_arvalid) begin
      fail($sformatf("background load of image %0d ended with DRAM reads outstanding", image));
    end
    reg_read("IRQ_STATUS", data);
    if (error_code == 0 && (!data[IRQ_LOAD_DONE] || data[IRQ_LOAD_ERR])) begin
      fail($sformatf(
           "background load of image %0d: IRQ_STATUS 0x%08h, expected LOAD_DONE", image, data));
    end
    if (error_code != 0 && (!data[IRQ_LOAD_ERR] || data[IRQ_LOAD_DONE])) begin
      fail($sformatf(
           "background load of image %0d: IRQ_STATUS 0x%08h, expected LOAD_ERR", image, data));
    end
    if ((data & (field("IRQ.ECC_UE") | field("IRQ.ECC_CE"))) != 0) begin
      fail($sformatf("background load set an ECC cause, IRQ_STATUS 0x%08h", data));
    end
    reg_write("IRQ_STATUS", field("IRQ.LOAD_DONE") | field("IRQ.LOAD_ERR"));
    reg_read("LOAD_STATUS", data);
    if (field_get(
        data, "LOAD_STATUS.ERR_CODE"
      ) != 32'(error_code) || field_get(
        data, "LOAD_STATUS.DONE"
      ) != 32'(error_code == 0) || field_get(
        data, "LOAD_STATUS.ERROR"
      ) != 32'(error_code != 0) || field_get(
        data, "LOAD_STATUS.BANK"
      ) != 32'(target_bank)) begin
      fail($sformatf(
           "background load of image %0d: LOAD_STATUS 0x%08h, expected code %0d bank %0d",
           image,
           data,
           error_code,
           target_bank
           ));
    end

    // The active bank stays active and valid, the target is valid only after a success
    reg_read("STATUS", data);
    if (field_get(
        data, "STATUS.ACTIVE_BANK"
      ) != 32'(1 - target_bank) || field_get(
        data, "STATUS.MODEL_VALID"
      ) != 1 || field_get(
        data, "STATUS.LOAD_BUSY"
      ) != 0 || field_get(
        data, "STATUS.INGEST_CLOSED"
      ) != 0 || field_get(
        data, "STATUS.BANK_VALID"
      ) != ((error_code == 0) ? 32'h3 : 32'(1) << (1 - target_bank))) begin
      fail($sformatf("after the background load of image %0d STATUS is 0x%08h", image, data));
    end
    if (error_code == 0) begin
      reg_expect("LOAD_CRC", 32'(mf($sformatf("image_%0d_crc", image))));
    end
    reg_read("LOAD_CYCLES", cycles);
    $display(
      "tb: background load of image %0d into bank %0d ended with code %0d at cycle %0d, LOAD_CYCLES %0d",
      image, target_bank, error_code, irq_cycle, cycles);
  endtask

  // -------------------------------------------------------------------------
  // Swaps

  // Write SWAP_SEQ and arm; the arm's BVALID cycle is returned
  task automatic swap_arm(input longint seq, output longint bvalid_cycle,
                          input longint launch = -1);
    logic [31:0] data;
    reg_write("SWAP_SEQ", 32'(seq));
    reg_write("SWAP_CTRL", field("SWAP_CTRL.ARM"), -1, -1, launch);
    bvalid_cycle = last_bvalid;

    // Read once the arm's check and its flag have had time to show
    while (cycle < bvalid_cycle + 4) @(posedge clk);
    reg_read("SWAP_STATUS", data);
    if (field_get(data, "SWAP_STATUS.REFUSED") != 0) begin
      fail($sformatf("arm for seq %0d refused, SWAP_STATUS 0x%08h", seq, data));
    end
    if (field_get(data, "SWAP_STATUS.ARMED") != 1 && field_get(data, "SWAP_STATUS.DONE") != 1) begin
      fail($sformatf("arm for seq %0d: SWAP_STATUS 0x%08h shows neither ARMED nor DONE", seq, data
           ));
    end
    $display("tb: swap armed for seq %0d, BVALID at cycle %0d", seq, bvalid_cycle);
  endtask

  // Poll until the swap is done, check what it shows and clear DONE and its cause
  task automatic swap_wait(input longint seq, input int new_bank, output longint seen_cycle,
                           input logic [NUM_BANKS-1:0] valid = '1);
    logic [31:0] data;
    longint waited;
    waited = 0;
    seen_cycle = -1;
    do begin
      wait_cycles(SWAP_POLL_CYCLES);
      waited += SWAP_POLL_CYCLES;
      reg_read("SWAP_STATUS", data);
    end while (field_get(
      data, "SWAP_STATUS.DONE"
    ) != 1 && waited < SWAP_TIMEOUT);
    if (field_get(data, "SWAP_STATUS.DONE") != 1) begin
      fail($sformatf("swap at seq %0d not done after %0d cycles", seq, waited));
      return;
    end
    seen_cycle = last_rvalid;
    if (field_get(
        data, "SWAP_STATUS.ARMED"
      ) != 0 || field_get(
        data, "SWAP_STATUS.REFUSED"
      ) != 0) begin
      fail($sformatf("after the swap at seq %0d SWAP_STATUS is 0x%08h", seq, data));
    end
    reg_expect("SWAP_LAST_SEQ", 32'(seq));
    reg_read("STATUS", data);
    if (field_get(
        data, "STATUS.ACTIVE_BANK"
      ) != 32'(new_bank) || field_get(
        data, "STATUS.BANK_VALID"
      ) != 32'(valid) || field_get(
        data, "STATUS.MODEL_VALID"
      ) != 1) begin
      fail($sformatf("after the swap at seq %0d to bank %0d STATUS is 0x%08h", seq, new_bank, data
           ));
    end
    reg_read("IRQ_STATUS", data);
    if (!data[IRQ_SWAP_DONE] || data[IRQ_SWAP_ERR]) begin
      fail($sformatf("after the swap at seq %0d IRQ_STATUS is 0x%08h", seq, data));
    end
    reg_write("SWAP_STATUS", field("SWAP_STATUS.DONE"));
    reg_write("IRQ_STATUS", field("IRQ.SWAP_DONE"));
    reg_expect("SWAP_STATUS", 0);
    reg_expect("IRQ_STATUS", 0, -1, -1, field("IRQ.SWAP_DONE"));
    $display("tb: swap to bank %0d at seq %0d seen at cycle %0d", new_bank, seq, seen_cycle);
  endtask

  // Events of one accepted run at full rate: sequence number equals event index
  task automatic check_swap_point(input longint seq, input int new_bank);
    if (u_sb.seq_of(int'(seq)) != seq || u_sb.seq_of(int'(seq) - 1) != seq - 1) begin
      fail($sformatf("events %0d and %0d do not carry their index as sequence number", seq - 1, seq
           ));
    end else if (u_sb.bank_of(
        int'(seq)
      ) != new_bank || u_sb.bank_of(
        int'(seq) - 1
      ) != 1 - new_bank) begin
      fail($sformatf(
           "swap at seq %0d: banks %0d then %0d, expected %0d then %0d",
           seq,
           u_sb.bank_of(
             int'(seq) - 1
           ),
           u_sb.bank_of(
             int'(seq)
           ),
           1 - new_bank,
           new_bank
           ));
    end
  endtask

  // Eighth beat of the event with an index at full rate, predicted from an earlier event
  task automatic predict_eighth(input int index, input int ahead, output longint eighth);
    while (u_sb.first_cycle_of(index - ahead) < 0) @(posedge clk);
    eighth = u_sb.first_cycle_of(index - ahead) + longint'(EVENT_SLOT_CYCLES) * ahead +
      BEATS_PER_EVENT - 1;
  endtask

  task automatic check_no_loss();
    longint value;
    counter_read(COUNTER_REJECTED, value);
    if (value != 0 || u_sb.total_rejected != 0) fail($sformatf("%0d events rejected", value));
    counter_read(COUNTER_OVERRUN, value);
    if (value != 0 || u_sb.total_overrun != 0) fail($sformatf("%0d events overrun", value));
    if (u_sb.total_accepted != longint'(mf("events"))) begin
      fail($sformatf("%0d of %0d events accepted", u_sb.total_accepted, mf("events")));
    end
  endtask

  // -------------------------------------------------------------------------
  // Full-rate traffic with background loads and swaps

  task automatic test_swap_full_rate();
    longint started;
    longint ended;
    longint unused_cycle;
    longint next_seq;
    longint swap_seq[$];
    int swap_bank[$];
    int active;
    bringup();
    program_config(0);
    load(0);
    u_host.max_delay = 0;
    active = 0;
    fork
      play(0);
      begin
        wait_index(int'(mf("start_event")));
        for (int k = 0; k < mf("steps"); k++) begin
          int variant;
          int bank;
          variant = int'(mf($sformatf("step_%0d_variant", k)));
          bank = int'(mf($sformatf("variant_%0d_bank", variant)));
          if (bank == active) fail($sformatf("step %0d targets the active bank", k));

          // Background load of the inactive bank and its recipe
          if (mf($sformatf("step_%0d_kind", k)) == 0) begin
            int image;
            image = int'(mf($sformatf("variant_%0d_image", variant)));
            background_load_start(image, started);
            background_load_wait(image, 0, ended, bank);
            $display("tb: background load under full-rate traffic took %0d cycles",
                     ended - started);
            if (ended - started > LOAD_TIME_LIMIT) begin
              fail($sformatf("background load took more than %0d cycles", LOAD_TIME_LIMIT));
            end
            program_bank_config(int'(mf($sformatf("variant_%0d_config", variant))), bank);
          end

          // Arm some hundreds of events ahead and wait for the swap
          read_next_seq(next_seq);
          next_seq += mf($sformatf("step_%0d_ahead", k));
          u_sb.set_variant_seq(variant, next_seq);
          swap_arm(next_seq, unused_cycle);
          swap_wait(next_seq, bank, unused_cycle);
          swap_seq.push_back(next_seq);
          swap_bank.push_back(bank);
          active = bank;
        end
      end
    join
    final_checks();
    check_no_loss();
    for (int k = 0; k < swap_seq.size(); k++) check_swap_point(swap_seq[k], swap_bank[k]);
    $display("tb: %0d swaps, %0d events in bank 0 and %0d in bank 1", swap_seq.size(),
             u_sb.accepted_in_bank(0), u_sb.accepted_in_bank(1));
    if (swap_seq.size() != mf("steps")) fail("not every planned swap happened");
  endtask

  // -------------------------------------------------------------------------
  // A direct load after a swap writes the active bank in place

  task automatic test_swap_direct_load();
    longint started;
    longint unused_cycle;
    longint next_seq;
    longint first_swap;
    longint second_swap;
    logic [31:0] data;
    recipe_t recipe_a;
    recipe_t recipe_b;
    int polls;
    bringup();
    program_config(0);
    load(0);
    background_load_start(1, started);
    background_load_wait(1, 0, unused_cycle, 1);
    program_bank_config(1, 1);
    read_recipe(0, recipe_a);
    read_recipe(1, recipe_b);
    fork
      play(0);
      begin
        // Swap to bank 1
        wait_index(int'(mf("arm_event")));
        read_next_seq(next_seq);
        first_swap = next_seq + mf("swap_ahead");
        u_sb.set_variant_seq(1, first_swap);
        swap_arm(first_swap, unused_cycle);
        swap_wait(first_swap, 1, unused_cycle);

        // Direct load of model C with bank 1 active: it must write bank 1 in place
        wait_cycles(200);
        load_start(2, started);
        u_sb.set_variant(2, started);
        polls = 0;
        do begin
          reg_read("STATUS", data);
          polls++;
        end while (field_get(
          data, "STATUS.MODEL_VALID"
        ) != 0 && polls < 1000);
        if (polls >= 1000) fail("MODEL_VALID did not drop after the direct load start");
        if (field_get(
            data, "STATUS.ACTIVE_BANK"
          ) != 1 || field_get(
            data, "STATUS.BANK_VALID"
          ) != 32'h1 || field_get(
            data, "STATUS.INGEST_CLOSED"
          ) != 1) begin
          fail($sformatf("during the direct load into bank 1 STATUS is 0x%08h", data));
        end
        load_wait(2, 0, unused_cycle);
        reg_read("STATUS", data);
        if (field_get(
            data, "STATUS.ACTIVE_BANK"
          ) != 1 || field_get(
            data, "STATUS.BANK_VALID"
          ) != 3) begin
          fail($sformatf("after the direct load STATUS is 0x%08h", data));
        end
        reg_read("LOAD_STATUS", data);
        if (field_get(data, "LOAD_STATUS.BANK") != 1) begin
          fail($sformatf("the direct load after the swap reports LOAD_STATUS 0x%08h", data));
        end

        // Both banks keep their registers
        expect_recipe(recipe_a, 0);
        expect_recipe(recipe_b, 1);

        // Swap back to bank 0 without a load
        wait_index(u_stream.current_index + int'(mf("after_load_events")));
        read_next_seq(next_seq);
        second_swap = next_seq + mf("swap_ahead");
        u_sb.set_variant_seq(0, second_swap);
        swap_arm(second_swap, unused_cycle);
        swap_wait(second_swap, 0, unused_cycle);
      end
    join
    final_checks();
    $display(
      "tb: %0d events with A in bank 0, %0d with B in bank 1, %0d with C in bank 1, %0d rejected",
      u_sb.accepted_with(0), u_sb.accepted_with(1), u_sb.accepted_with(2), u_sb.total_rejected);
    if (u_sb.accepted_with(
        1
      ) == 0 || u_sb.accepted_with(
        2
      ) == 0 || u_sb.accepted_in_bank(
        0
      ) == 0 || u_sb.total_rejected == 0) begin
      fail("the direct load after the swap did not see every phase");
    end
    if (u_sb.last_trigger_in_bank(0) < 0 || u_sb.seq_next <= second_swap) begin
      fail("no event decided after the swap back to bank 0");
    end
  endtask

  // -------------------------------------------------------------------------
  // Writes to the old bank and a background load right after a swap

  longint dram_request_rise = -1;
  logic   dram_arvalid_before = 1'b0;

  always @(posedge clk) begin
    if (dram_arvalid === 1'b1 && !dram_arvalid_before) dram_request_rise = cycle;
    dram_arvalid_before = (dram_arvalid === 1'b1);
  end

  task automatic test_swap_write_hold();
    longint started;
    longint unused_cycle;
    longint next_seq;
    longint swaps[3];
    longint eighth;
    longint first_bvalid;
    longint read_cycle;
    longint old_last;
    longint bound;
    longint first_request;
    longint launch;
    int latency;
    logic [31:0] data;
    logic [1:0] response;
    recipe_t recipe_new;
    recipe_t recipe_c;
    int offset;

    // Cycles from the swapping event's eighth beat to the first write's unheld BVALID
    offset = 1;
    void'($value$plusargs("HOLD_OFFSET=%d", offset));
    bringup();
    program_config(0);
    load(0);
    background_load_start(1, started);
    background_load_wait(1, 0, unused_cycle, 1);
    program_bank_config(1, 1);
    read_recipe(2, recipe_new);
    read_recipe(3, recipe_c);
    measure_write_latency(latency);
    u_host.max_delay = 0;
    fork
      play(0);
      begin
        // Swap to bank 1 a few events ahead
        wait_index(int'(mf("arm_event")));
        read_next_seq(next_seq);
        swaps[0] = next_seq + mf("swap_ahead");
        u_sb.set_variant_seq(1, swaps[0]);
        swap_arm(swaps[0], unused_cycle);

        // Every bank 0 register written with BVALID due in the cycle after the swap. Events of
        // bank 0 stay in flight for L cycles, so the first write must wait for the last of them.
        predict_eighth(int'(swaps[0]), 4, eighth);
        fork
          write_recipe(recipe_new, 0, eighth + offset - latency, first_bvalid);
          u_host.read(reg_address("STATUS"), data, response, read_cycle, eighth + 12);
        join
        old_last = eighth - EVENT_SLOT_CYCLES + LATENCY;
        bound = eighth + offset + LATENCY + EVENT_SLOT_CYCLES;
        $display(
          "tb: swap at cycle %0d, first bank 0 write BVALID at %0d (due at %0d), last bank 0 trigger due at %0d, bound %0d",
          eighth, first_bvalid, eighth + offset, old_last, bound);
        $display(
          "tb: first bank 0 write held %0d cycles, BVALID %0d cycles after the last bank 0 trigger",
          first_bvalid - eighth - offset, first_bvalid - old_last);
        $display("tb: BVALID of the next bank 0 writes at cycles %0d, %0d and %0d",
                 recipe_bvalid[1], recipe_bvalid[2], recipe_bvalid[3]);
        $display("tb: STATUS read launched at cycle %0d completed at cycle %0d: 0x%08h",
                 eighth + 12, read_cycle, data);
        if (first_bvalid <= old_last) begin
          fail($sformatf(
               "bank 0 write completed at cycle %0d with bank 0 events in flight", first_bvalid));
        end
        if (first_bvalid > bound) begin
          fail($sformatf("bank 0 write held to cycle %0d, past the bound %0d", first_bvalid, bound
               ));
        end

        // Reads go on while the write is held, which is unused_cycle only when the write was held
        if (response !== RESP_OKAY) fail("STATUS read during the write hold not answered OKAY");
        if (first_bvalid > eighth + 12 && read_cycle >= first_bvalid) begin
          fail("a register read did not complete while the write was held");
        end
        if (field_get(data, "STATUS.ACTIVE_BANK") != 1) fail("ACTIVE_BANK not 1 after the swap");
        swap_wait(swaps[0], 1, unused_cycle);
        if (u_sb.last_trigger_in_bank(0) != old_last) begin
          fail(
            $sformatf(
            "last bank 0 trigger at cycle %0d, expected %0d", u_sb.last_trigger_in_bank(0), old_last
            ));
        end
        expect_recipe(recipe_new, 0);

        // Back to bank 0 with its new recipe, and at once a background load into bank 1
        load_address(2);
        read_next_seq(next_seq);
        swaps[1] = next_seq + mf("swap_ahead");
        u_sb.set_variant_seq(2, swaps[1]);
        swap_arm(swaps[1], unused_cycle);
        predict_eighth(int'(swaps[1]), 4, eighth);
        dram_request_rise = -1;
        reg_write("LOAD_CTRL", field("LOAD_CTRL.SHADOW"), -1, -1, eighth + 2 - latency);
        started = last_bvalid;
        loads++;
        reg_read("STATUS", data);
        if (field_get(
            data, "STATUS.LOAD_BUSY"
          ) != 1 || field_get(
            data, "STATUS.BANK_VALID"
          ) != 1) begin
          fail($sformatf("right after the background load start STATUS is 0x%08h", data));
        end
        while (dram_request_rise < 0 && cycle < started + LOAD_TIMEOUT) @(posedge clk);
        first_request = dram_request_rise;
        old_last = eighth - EVENT_SLOT_CYCLES + LATENCY;

        // The loader's wait and its RAM writes are not visible at the ports. Its reads are,
        // and the loader reads only after its wait, so the first read bounds the wait's end.
        $display(
          "tb: swap back at cycle %0d, load start BVALID at %0d, first DRAM read at %0d, last bank 1 trigger due at %0d",
          eighth, started, first_request, old_last);
        if (started != eighth + 2) fail("load start BVALID not at the planned cycle");
        if (first_request <= old_last) begin
          fail($sformatf(
               "background load read DRAM at cycle %0d with bank 1 events in flight", first_request
               ));
        end
        swap_wait(swaps[1], 0, unused_cycle, 2'b01);
        background_load_wait(2, 0, unused_cycle, 1);
        if (u_sb.last_trigger_in_bank(1) != old_last) begin
          fail(
            $sformatf(
            "last bank 1 trigger at cycle %0d, expected %0d", u_sb.last_trigger_in_bank(1), old_last
            ));
        end

        // Bank 1 registers with nothing in flight complete at once
        launch = cycle + 10;
        write_recipe(recipe_c, 1, launch, first_bvalid);
        if (first_bvalid != launch + latency) begin
          fail($sformatf(
               "bank 1 write with no bank 1 event in flight took %0d cycles, not %0d",
               first_bvalid - launch,
               latency
               ));
        end
        expect_recipe(recipe_c, 1);

        // Swap to model C
        read_next_seq(next_seq);
        swaps[2] = next_seq + mf("swap_ahead");
        u_sb.set_variant_seq(3, swaps[2]);
        swap_arm(swaps[2], unused_cycle);
        swap_wait(swaps[2], 1, unused_cycle);
      end
    join
    final_checks();
    check_no_loss();
    check_swap_point(swaps[0], 1);
    check_swap_point(swaps[1], 0);
    check_swap_point(swaps[2], 1);
    for (int v = 0; v < 4; v++) begin
      $display("tb: variant %0d decided %0d events", v, u_sb.accepted_with(v));
      if (u_sb.accepted_with(v) == 0) fail($sformatf("no event decided with variant %0d", v));
    end
  endtask

  // -------------------------------------------------------------------------
  // Background load at full rate, then a readback error in the shadow bank

  task automatic test_swap_bg_load();
    longint started;
    longint ended;
    longint beats;
    longint planted;
    logic [31:0] cycles;
    int lane;
    int address;
    bringup();
    program_config(0);
    load(0);
    u_host.max_delay = 0;
    lane = int'(mf("parity_lane"));
    address = int'(mf("parity_address"));
    fork
      play(0);
      begin
        wait_index(int'(mf("start_event")));
        u_dram.latency = DRAM_LATENCY;
        background_load_start(1, started);
        background_load_wait(1, 0, ended, 1);
        reg_read("LOAD_CYCLES", cycles);
        $display(
          "tb: full image of %0d beats at %0d lanes loaded in the background in %0d cycles from BVALID to o_irq (LOAD_CYCLES %0d), DRAM latency %0d",
          mf("image_1_beats"), NUM_LANES, ended - started, cycles, u_dram.latency);
        if (ended - started > mf("load_bound")) begin
          fail($sformatf("background load took more than %0d cycles", mf("load_bound")));
        end

        // Flip a check bit of a shadow leaf word once every image beat has arrived, so the
        // load has written it and the readback has not reached it. The corrected error fails the
        // readback, and goes to no log.
        beats = longint'(u_dram.beats_returned);
        background_load_start(1, started);
        while (u_dram.beats_returned < beats + mf(
          "image_1_beats"
        ) && cycle < started + LOAD_TIMEOUT)
        @(posedge clk);
        planted = cycle;
        backdoor_flip_bank(0, 1, lane, LEAF_MEMORY, address, LEAF_WORD_BITS - 1);
        $display("tb: check bit 5 of bank 1 leaf word %0d of lane %0d flipped at cycle %0d",
                 address, lane, planted);
        background_load_wait(1, 6, ended, 1);
        reg_expect("UE_STATUS", 0);
        reg_expect("CE_STATUS", 0);
        reg_expect("COUNTER", 0, COUNTER_UNCORRECTABLE);
        reg_expect("COUNTER", 0, COUNTER_CORRECTED);
        bank_ue_expect("after the readback error", 2'b00);
      end
    join
    final_checks();
    check_no_loss();
    if (u_sb.accepted_in_bank(1) != 0 || u_sb.total_parity != 0) begin
      fail("an event was decided in the shadow bank or marked with an error");
    end
  endtask
