// Events in flight per bank

module oph_inflight
  import oph_pkg::*;
(
  input  logic                         i_clk,
  input  logic                         i_rst_n,
  input  logic                         i_accept,
  input  bank_t                        i_accept_bank,
  input  logic                         i_retire,
  input  bank_t                        i_retire_bank,
  output logic         [NUM_BANKS-1:0] o_bank_busy,
  input  logic                         i_accept_engine,
  input  logic                         i_result_valid,
  input  logic                         i_result_engine,
  output engine_mask_t                 o_engine_busy
);

  localparam logic [INFLIGHT_W-1:0] COUNT_MAX = '1;

  typedef logic [INFLIGHT_W-1:0] count_t;

  logic   [  NUM_BANKS-1:0] accept_hit;
  logic   [  NUM_BANKS-1:0] retire_hit;
  count_t [  NUM_BANKS-1:0] count_r;
  count_t [  NUM_BANKS-1:0] count_nxt;
  logic   [  NUM_BANKS-1:0] nonzero_r;

  logic   [NUM_ENGINES-1:0] push_hit;
  logic   [NUM_ENGINES-1:0] result_hit;
  count_t [NUM_ENGINES-1:0] engine_count_r;
  count_t [NUM_ENGINES-1:0] engine_count_nxt;
  logic   [NUM_ENGINES-1:0] engine_nonzero_r;

  // Count pushes and triggers of each bank
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      accept_hit[bank] = i_accept && (i_accept_bank == bank_t'(bank));
      retire_hit[bank] = i_retire && (i_retire_bank == bank_t'(bank));
      count_nxt[bank]  = count_r[bank] + count_t'(accept_hit[bank]) - count_t'(retire_hit[bank]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r   <= '0;
      nonzero_r <= '0;
    end else begin
      count_r <= count_nxt;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        nonzero_r[bank] <= (count_nxt[bank] != '0);
      end
    end
  end

  // Cover the push cycle, which the count shows only from the next cycle
  assign o_bank_busy = nonzero_r | accept_hit;

  // Count the events that each engine holds, from the push to the merge's output
  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      push_hit[engine] = i_accept && (i_accept_engine == 1'(engine));
      result_hit[engine] = i_result_valid && (i_result_engine == 1'(engine));
      engine_count_nxt[engine] = engine_count_r[engine] + count_t'(push_hit[engine])
          - count_t'(result_hit[engine]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      engine_count_r   <= '0;
      engine_nonzero_r <= '0;
    end else begin
      engine_count_r <= engine_count_nxt;
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        engine_nonzero_r[engine] <= (engine_count_nxt[engine] != '0);
      end
    end
  end

  assign o_engine_busy = engine_nonzero_r | push_hit;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || !$sampled(i_rst_n));

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_check
    // A push never wraps the count and a trigger never finds it empty
    overflow_a :
    assert property (accept_hit[bank] |-> count_r[bank] != COUNT_MAX)
    else $error("oph_inflight: bank %0d count overflows", bank);

    underflow_a :
    assert property (retire_hit[bank] |-> count_r[bank] != '0)
    else $error("oph_inflight: bank %0d trigger with no event counted", bank);

    nonzero_a :
    assert property (nonzero_r[bank] == (count_r[bank] != '0))
    else $error("oph_inflight: bank %0d busy flag differs from its count", bank);
  end

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : gen_engine_check
    // An engine never holds more events than its count takes, nor returns one it lacks
    engine_overflow_a :
    assert property (push_hit[engine] |-> engine_count_r[engine] != COUNT_MAX)
    else $error("oph_inflight: engine %0d count overflows", engine);

    engine_underflow_a :
    assert property (result_hit[engine] |-> engine_count_r[engine] != '0)
    else $error("oph_inflight: engine %0d result with no event counted", engine);

    engine_nonzero_a :
    assert property (engine_nonzero_r[engine] == (engine_count_r[engine] != '0))
    else $error("oph_inflight: engine %0d busy flag differs from its count", engine);
  end
`endif

endmodule
