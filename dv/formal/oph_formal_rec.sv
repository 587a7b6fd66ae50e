// Record FIFO proof wrapper

module oph_formal_rec
  import oph_pkg::*;
(
  input  logic      i_clk,
  input  logic      i_rst_n,
  input  logic      i_decision_valid,
  input  decision_t i_decision,
  input  logic      i_rec_tready,
  output logic      o_rec_tvalid,
  output logic      o_decision_allowed
);

  localparam int FILL_W = $clog2(RECORD_FIFO_BEATS + 1);
  localparam int SINCE_W = $clog2(EVENT_SLOT_CYCLES + 1);
  localparam logic [SINCE_W-1:0] SINCE_FULL = SINCE_W'(EVENT_SLOT_CYCLES);
  localparam logic [FILL_W-1:0] FIFO_BEATS = FILL_W'(RECORD_FIFO_BEATS);
  localparam logic [FILL_W-1:0] RECORD_SIZE = FILL_W'(RECORD_BEATS);
  localparam int PHASE_W = $clog2(RECORD_BEATS);
  localparam int WAIT_W = 3;
  localparam logic [WAIT_W-1:0] WAIT_LIMIT = WAIT_W'(2);

  logic [AXIS_DATA_W-1:0] tdata;
  logic tlast;
  logic count_sent;
  logic count_dropped;

  oph_rec u_rec (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_decision_valid(i_decision_valid),
    .i_decision      (i_decision),
    .o_rec_tvalid    (o_rec_tvalid),
    .i_rec_tready    (i_rec_tready),
    .o_rec_tdata     (tdata),
    .o_rec_tlast     (tlast),
    .o_count_sent    (count_sent),
    .o_count_dropped (count_dropped)
  );

  // Space decisions an event slot apart, as the trigger does
  logic [SINCE_W-1:0] since_decision_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_decision_r <= SINCE_FULL;
    end else if (i_decision_valid) begin
      since_decision_r <= SINCE_W'(1);
    end else if (since_decision_r < SINCE_FULL) begin
      since_decision_r <= since_decision_r + 1'b1;
    end
  end

  assign o_decision_allowed = (since_decision_r == SINCE_FULL);

  // Beats held for records admitted and not yet taken
  logic take;
  logic decision_r;
  logic admitted;
  logic fits_r;
  logic [FILL_W-1:0] held_r;
  logic [FILL_W-1:0] held;
  logic [FILL_W-1:0] records_r;
  logic [FILL_W-1:0] records;
  logic [PHASE_W-1:0] phase_r;
  logic record_end;

  assign take = o_rec_tvalid && i_rec_tready;
  assign admitted = decision_r && !count_dropped;
  assign held = held_r + (admitted ? RECORD_SIZE : '0);
  assign records = records_r + FILL_W'(admitted);
  assign record_end = take && (phase_r == PHASE_W'(RECORD_BEATS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decision_r <= 1'b0;
      fits_r <= 1'b0;
      held_r <= '0;
      records_r <= '0;
      phase_r <= '0;
    end else begin
      decision_r <= i_decision_valid;
      fits_r <= (held + RECORD_SIZE <= FIFO_BEATS);
      held_r <= held - FILL_W'(take);
      records_r <= records - FILL_W'(record_end);
      if (take) begin
        phase_r <= record_end ? '0 : phase_r + 1'b1;
      end
    end
  end

  // Remember the output while it is stalled
  logic stalled_r;
  logic [AXIS_DATA_W-1:0] tdata_r;
  logic tlast_r;
  logic record_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stalled_r <= 1'b0;
      record_end_r <= 1'b0;
    end else begin
      stalled_r <= o_rec_tvalid && !i_rec_tready;
      record_end_r <= record_end;
    end
  end

  always_ff @(posedge i_clk) begin
    tdata_r <= tdata;
    tlast_r <= tlast;
  end

  // Beats written and beats still to write, from the unit's own state
  logic [FILL_W-1:0] written;
  logic [FILL_W-1:0] pending;

  assign written = u_rec.unread_r + FILL_W'(u_rec.out_valid_r);
  assign pending = !u_rec.write_active_r ? '0 : FILL_W'(RECORD_BEATS) - FILL_W'(u_rec.write_beat_r);

  // Count cycles a held beat waits for TVALID
  logic [WAIT_W-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else if (held != '0 && !o_rec_tvalid) begin
      wait_r <= (wait_r == '1) ? wait_r : wait_r + 1'b1;
    end else begin
      wait_r <= '0;
    end
  end

`ifdef FORMAL
  // Start in reset
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  reset_first_m :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // Decisions come at most one per event slot
  decision_spacing_m :
  assume property (@(posedge i_clk) !i_rst_n || !i_decision_valid || o_decision_allowed);

  // A record is admitted exactly when all its beats fit
  admit_p :
  assert property (@(posedge i_clk) !i_rst_n || !decision_r || count_dropped == !fits_r);

  drop_only_decision_p :
  assert property (@(posedge i_clk) !i_rst_n || !count_dropped || decision_r);

  // Occupancy stays within the FIFO
  occupancy_p :
  assert property (@(posedge i_clk) !i_rst_n || held <= FIFO_BEATS);

  // Only admitted beats leave, as whole records with TLAST on the last beat
  take_held_p :
  assert property (@(posedge i_clk) !i_rst_n || !o_rec_tvalid || held != '0);

  whole_records_p :
  assert property (@(posedge i_clk) !i_rst_n || held == records * RECORD_SIZE - FILL_W'(phase_r));

  tlast_p :
  assert property (@(posedge i_clk) !i_rst_n || !o_rec_tvalid ||
                   tlast == (phase_r == PHASE_W'(RECORD_BEATS - 1)));

  sent_p :
  assert property (@(posedge i_clk) !i_rst_n || count_sent == record_end_r);

  // Output holds while the sink stalls
  stable_p :
  assert property (@(posedge i_clk) !i_rst_n || !stalled_r ||
                   (o_rec_tvalid && tdata == tdata_r && tlast == tlast_r));

  // A held beat reaches TVALID within WAIT_LIMIT cycles
  progress_p :
  assert property (@(posedge i_clk) !i_rst_n || wait_r <= WAIT_LIMIT);

  // Strengthen the induction
  reserved_match_p :
  assert property (@(posedge i_clk) !i_rst_n || u_rec.reserved_r == held);

  phase_match_p :
  assert property (@(posedge i_clk) !i_rst_n || 32'(u_rec.out_beat_r) == 32'(phase_r));

  written_match_p :
  assert property (@(posedge i_clk) !i_rst_n || u_rec.reserved_r == written + pending);

  write_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((!u_rec.write_active_r || since_decision_r <= SINCE_W'(RECORD_BEATS)) &&
                    (u_rec.write_beat_r == '0 || u_rec.write_active_r) &&
                    u_rec.write_beat_r != 2'd3 && u_rec.out_beat_r != 2'd3 &&
                    since_decision_r <= SINCE_FULL && (!decision_r || since_decision_r == 1) &&
                    (!u_rec.write_active_r ||
                     32'(u_rec.write_beat_r) + 1 == 32'(since_decision_r))));

  pointer_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   u_rec.write_pointer_r - u_rec.read_pointer_r == 7'(u_rec.unread_r));

  wait_match_p :
  assert property (@(posedge i_clk) !i_rst_n || o_rec_tvalid || u_rec.unread_r != '0 ||
                   held == pending);

  // Reachability of the checked events
  sent_c :
  cover property (@(posedge i_clk) i_rst_n && count_sent && o_rec_tvalid);
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Decisions come at most one per event slot
  decision_spacing_m :
  assume property (i_rst_n && i_decision_valid |=> !i_decision_valid [* (EVENT_SLOT_CYCLES - 1)]);

  // A record is admitted exactly when all its beats fit
  admit_p :
  assert property (i_rst_n && i_decision_valid |=> count_dropped == !fits_r)
  else $error("oph_formal_rec: drop %0d with %0d beats held", count_dropped, held_r);

  drop_only_decision_p :
  assert property (count_dropped |-> $past(i_decision_valid))
  else $error("oph_formal_rec: drop count without a decision");

  // Occupancy stays within the FIFO
  occupancy_p :
  assert property (held <= FIFO_BEATS)
  else $error("oph_formal_rec: %0d beats held", held);

  // Only admitted beats leave, as whole records with TLAST on the last beat
  take_held_p :
  assert property (o_rec_tvalid |-> held != '0)
  else $error("oph_formal_rec: beat offered with nothing admitted");

  whole_records_p :
  assert property (held == records * RECORD_SIZE - FILL_W'(phase_r))
  else $error("oph_formal_rec: %0d beats held for %0d records at beat %0d", held, records, phase_r);

  tlast_p :
  assert property (o_rec_tvalid |-> tlast == (phase_r == PHASE_W'(RECORD_BEATS - 1)))
  else $error("oph_formal_rec: TLAST on beat %0d", phase_r);

  sent_p :
  assert property (i_rst_n && (take && tlast) |=> count_sent)
  else $error("oph_formal_rec: record taken but not counted");

  sent_only_p :
  assert property (count_sent |-> $past(take && tlast))
  else $error("oph_formal_rec: sent count without a record");

  // Output holds while the sink stalls
  stable_p :
  assert property (i_rst_n && (o_rec_tvalid && !i_rec_tready) |=> o_rec_tvalid && $stable(
      tdata
  ) && $stable(
      tlast
  ))
  else $error("oph_formal_rec: output changed while stalled");

  // A held beat reaches TVALID within WAIT_LIMIT cycles
  progress_p :
  assert property (wait_r <= WAIT_LIMIT)
  else $error("oph_formal_rec: beats held %0d cycles without TVALID", wait_r);
`endif

endmodule
