// In-flight count proof wrapper

module oph_formal_inflight
  import oph_pkg::*;
(
  input  logic                         i_clk,
  input  logic                         i_rst_n,
  input  logic                         i_accept,
  input  bank_t                        i_accept_bank,
  input  logic                         i_accept_engine,
  output logic                         o_accept_allowed,
  output logic         [NUM_BANKS-1:0] o_bank_busy,
  output engine_mask_t                 o_engine_busy
);

  // The trigger of an event leaves this many cycles after its metadata push
  localparam int FLIGHT = LATENCY - INGEST_STAGES;
  localparam int SINCE_W = $clog2(EVENT_SLOT_CYCLES + 1);
  localparam logic [SINCE_W-1:0] SINCE_FULL = SINCE_W'(EVENT_SLOT_CYCLES);
  localparam int TOTAL_W = $clog2(FLIGHT + 1);

  // The merge's output event leaves the engine's result this many cycles after the push
  localparam int RESULT_DELAY = ENGINE_STAGES + MERGE_STAGES;

  logic  retire;
  bank_t retire_bank;
  logic  result_valid;
  logic  result_engine;

  oph_inflight u_inflight (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_accept       (i_accept),
    .i_accept_bank  (i_accept_bank),
    .i_retire       (retire),
    .i_retire_bank  (retire_bank),
    .o_bank_busy    (o_bank_busy),
    .i_accept_engine(i_accept_engine),
    .i_result_valid (result_valid),
    .i_result_engine(result_engine),
    .o_engine_busy  (o_engine_busy)
  );

  // Space pushes an event slot apart, as the ingest does
  logic [SINCE_W-1:0] since_accept_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_accept_r <= SINCE_FULL;
    end else if (i_accept) begin
      since_accept_r <= SINCE_W'(1);
    end else if (since_accept_r < SINCE_FULL) begin
      since_accept_r <= since_accept_r + 1'b1;
    end
  end

  assign o_accept_allowed = (since_accept_r == SINCE_FULL);

  // Carry every pushed event, its bank and its engine to its trigger
  logic [FLIGHT-1:0] flight_r;
  logic [FLIGHT-1:0] flight_bank_r;
  logic [FLIGHT-1:0] flight_engine_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      flight_r <= {flight_r[FLIGHT-2:0], i_accept};
    end
  end

  always_ff @(posedge i_clk) begin
    flight_bank_r <= {flight_bank_r[FLIGHT-2:0], i_accept_bank};
    flight_engine_r <= {flight_engine_r[FLIGHT-2:0], i_accept_engine};
  end

  assign retire = flight_r[FLIGHT-1];
  assign retire_bank = flight_bank_r[FLIGHT-1];
  assign result_valid = flight_r[RESULT_DELAY-1];
  assign result_engine = flight_engine_r[RESULT_DELAY-1];

  // Count the events of one bank between push and trigger
  function automatic logic [TOTAL_W-1:0] in_flight(
      input logic [FLIGHT-1:0] flight, input logic [FLIGHT-1:0] flight_bank, input bank_t bank);
    logic [TOTAL_W-1:0] total;
    total = '0;
    for (int stage = 0; stage < FLIGHT; stage++) begin
      total = total + TOTAL_W'(flight[stage] && flight_bank[stage] == bank);
    end
    return total;
  endfunction

  // Check that no two flights are closer than an event slot
  function automatic logic flights_spaced(input logic [FLIGHT-1:0] flight);
    logic spaced;
    spaced = 1'b1;
    for (int stage = 0; stage < FLIGHT; stage++) begin
      for (int gap = 1; gap < EVENT_SLOT_CYCLES; gap++) begin
        if (stage + gap < FLIGHT && flight[stage] && flight[stage+gap]) begin
          spaced = 1'b0;
        end
      end
    end
    return spaced;
  endfunction

  // Check the recent flights against the push spacing counter
  function automatic logic flights_since(input logic [FLIGHT-1:0] flight,
                                         input logic [SINCE_W-1:0] since);
    logic agree;
    agree = 1'b1;
    for (int stage = 0; stage < EVENT_SLOT_CYCLES - 1; stage++) begin
      if (32'(since) < EVENT_SLOT_CYCLES && stage == 32'(since) - 1) begin
        agree = agree && flight[stage];
      end else if (32'(since) == EVENT_SLOT_CYCLES || stage < 32'(since) - 1) begin
        agree = agree && !flight[stage];
      end
    end
    return agree;
  endfunction

  // Count the events of one engine from push to the merge's output
  function automatic logic [TOTAL_W-1:0] held(input logic [FLIGHT-1:0] flight,
                                              input logic [FLIGHT-1:0] flight_engine,
                                              input logic engine);
    logic [TOTAL_W-1:0] total;
    total = '0;
    for (int stage = 0; stage < RESULT_DELAY; stage++) begin
      total = total + TOTAL_W'(flight[stage] && flight_engine[stage] == engine);
    end
    return total;
  endfunction

  // Events of each bank in flight: the one pushed now and those on their way
  logic [NUM_BANKS-1:0][TOTAL_W-1:0] flying;
  logic [NUM_BANKS-1:0] busy_expected;
  logic [NUM_ENGINES-1:0][TOTAL_W-1:0] holding;
  engine_mask_t engine_expected;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      flying[bank] = in_flight(flight_r, flight_bank_r, bank_t'(bank));
      busy_expected[bank] = (i_accept && i_accept_bank == bank_t'(bank)) || flying[bank] != '0;
    end
  end

  // Events each engine holds: the one pushed now and those up to the merge's output
  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      holding[engine] = held(flight_r, flight_engine_r, 1'(engine));
      engine_expected[engine] = (i_accept && i_accept_engine == 1'(engine)) ||
          holding[engine] != '0;
    end
  end

  // Deciding beat of the event pushed now and of the last one per engine, for the bounds
  // of FENCE_STATUS.BUSY: set within 3 cycles of the deciding beat, clear by the trigger
  localparam int BUSY_SET = 3;
  localparam int AGE_W = $clog2(LATENCY + 2);
  localparam logic [AGE_W-1:0] AGE_FULL = AGE_W'(LATENCY + 1);

  logic [NUM_ENGINES-1:0][AGE_W-1:0] age_r;
  logic [NUM_ENGINES-1:0][AGE_W-1:0] age;

  // Find the age of an engine's last push from the flight register, for the induction
  function automatic logic [AGE_W-1:0] push_age(input logic [FLIGHT-1:0] flight,
                                                input logic [FLIGHT-1:0] flight_engine,
                                                input logic engine);
    logic [AGE_W-1:0] found;
    found = AGE_FULL;
    for (int stage = FLIGHT - 1; stage >= 0; stage--) begin
      if (flight[stage] && flight_engine[stage] == engine) begin
        found = AGE_W'(stage + INGEST_STAGES + 1);
      end
    end
    return found;
  endfunction

  // Count cycles since the deciding beat of each engine's last event, the cycle before its push
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : gen_age
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        age_r[engine] <= AGE_FULL;
      end else if (i_accept && i_accept_engine == 1'(engine)) begin
        age_r[engine] <= AGE_W'(INGEST_STAGES + 1);
      end else if (age_r[engine] < AGE_FULL) begin
        age_r[engine] <= age_r[engine] + 1'b1;
      end
    end

    assign age[engine] = (i_accept && i_accept_engine == 1'(engine)) ? AGE_W'(INGEST_STAGES) :
        age_r[engine];
  end

`ifdef FORMAL
  // Start in reset
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  reset_first_m :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // Ingest: pushes an event slot apart
  accept_spacing_m :
  assume property (@(posedge i_clk) !i_rst_n || !i_accept || o_accept_allowed);

  // Busy exactly while an event of the bank is in flight, push and trigger cycles included
  busy_p :
  assert property (@(posedge i_clk) !i_rst_n || o_bank_busy == busy_expected);

  // The count is the number in flight, so it never wraps either way
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_count
    count_p :
    assert property (@(posedge i_clk) !i_rst_n ||
                     TOTAL_W'(u_inflight.count_r[bank]) == flying[bank]);
  end

  // An engine is busy from its event's push up to the merge's output of it
  engine_busy_p :
  assert property (@(posedge i_clk) !i_rst_n || o_engine_busy == engine_expected);

  // BUSY shows an event by the third cycle after its deciding beat and, once the engine's
  // last event has reached its trigger, shows nothing
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : gen_engine
    engine_count_p :
    assert property (@(posedge i_clk) !i_rst_n ||
                     TOTAL_W'(u_inflight.engine_count_r[engine]) == holding[engine]);

    busy_bound_p :
    assert property (@(posedge i_clk) !i_rst_n ||
                     (age[engine] > AGE_W'(BUSY_SET) || o_engine_busy[engine]) &&
                     (age[engine] < AGE_W'(LATENCY) || !o_engine_busy[engine]));
  end

  no_wrap_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((!retire || u_inflight.count_r[retire_bank] != '0) &&
                    (!i_accept || u_inflight.count_r[i_accept_bank] != '1)));

  // Strengthen the induction
  age_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (age_r[0] == push_age(flight_r, flight_engine_r, 1'b0) &&
                    age_r[1] == push_age(flight_r, flight_engine_r, 1'b1)));

  flight_spacing_p :
  assert property (@(posedge i_clk) !i_rst_n || (flights_spaced(
      flight_r
  ) && flights_since(
      flight_r, since_accept_r
  ) && since_accept_r <= SINCE_FULL));

  // Reachability of the checked events
  both_c :
  cover property (@(posedge i_clk) i_rst_n && o_bank_busy == '1 && retire);

  logic retired_r;

  always_ff @(posedge i_clk) begin
    retired_r <= i_rst_n && retire;
  end

  idle_again_c :
  cover property (@(posedge i_clk) i_rst_n && retired_r && o_bank_busy == '0);

  engines_busy_c :
  cover property (@(posedge i_clk) i_rst_n && o_engine_busy == '1 && result_valid);

  engine_idle_c :
  cover property (@(posedge i_clk) i_rst_n && o_engine_busy == 2'b01 && o_bank_busy != '0);
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Ingest: pushes an event slot apart
  accept_spacing_m :
  assume property (i_rst_n && i_accept |=> !i_accept [* (EVENT_SLOT_CYCLES - 1)]);

  // Busy exactly while an event of the bank is in flight, push and trigger cycles included
  busy_p :
  assert property (o_bank_busy == busy_expected)
  else $error("oph_formal_inflight: busy %b, events in flight %b", o_bank_busy, busy_expected);

  // The count is the number in flight, so it never wraps either way
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_count
    count_p :
    assert property (TOTAL_W'(u_inflight.count_r[bank]) == flying[bank])
    else
      $error(
          "oph_formal_inflight: bank %0d count %0d, in flight %0d",
          bank,
          u_inflight.count_r[bank],
          flying[bank]
      );
  end

  no_wrap_p :
  assert property ((!retire || u_inflight.count_r[retire_bank] != '0) &&
                   (!i_accept || u_inflight.count_r[i_accept_bank] != '1))
  else $error("oph_formal_inflight: count wraps");

  // An engine is busy from its event's push up to the merge's output of it
  engine_busy_p :
  assert property (o_engine_busy == engine_expected)
  else
    $error("oph_formal_inflight: engine busy %b, events held %b", o_engine_busy, engine_expected);

  // BUSY shows an event by the third cycle after its deciding beat and, once the engine's
  // last event has reached its trigger, shows nothing
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : gen_engine
    engine_count_p :
    assert property (TOTAL_W'(u_inflight.engine_count_r[engine]) == holding[engine])
    else
      $error(
          "oph_formal_inflight: engine %0d count %0d, held %0d",
          engine,
          u_inflight.engine_count_r[engine],
          holding[engine]
      );

    busy_bound_p :
    assert property ((age[engine] > AGE_W'(BUSY_SET) || o_engine_busy[engine]) &&
                     (age[engine] < AGE_W'(LATENCY) || !o_engine_busy[engine]))
    else $error("oph_formal_inflight: engine %0d busy %0d, %0d cycles after its deciding beat",
                engine, o_engine_busy[engine], age[engine]);
  end
`endif

endmodule
