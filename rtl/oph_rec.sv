// Record FIFO and stream

module oph_rec
  import oph_pkg::*;
(
  input  logic                        i_clk,
  input  logic                        i_rst_n,
  input  logic                        i_decision_valid,
  input  decision_t                   i_decision,
  output logic                        o_rec_tvalid,
  input  logic                        i_rec_tready,
  output logic      [AXIS_DATA_W-1:0] o_rec_tdata,
  output logic                        o_rec_tlast,
  output logic                        o_count_sent,
  output logic                        o_count_dropped
);

  localparam int FIFO_ADDR_W = $clog2(RECORD_FIFO_BEATS);
  localparam int FILL_W = $clog2(RECORD_FIFO_BEATS + 1);
  localparam int SCORE_FIELD_W = 32;
  localparam int SCORES_PER_BEAT = AXIS_DATA_W / SCORE_FIELD_W;
  localparam logic [FILL_W-1:0] FIFO_BEATS = FILL_W'(RECORD_FIFO_BEATS);
  localparam logic [FILL_W-1:0] RECORD_SIZE = FILL_W'(RECORD_BEATS);
  localparam logic [FILL_W-1:0] ACCEPT_LIMIT = FIFO_BEATS - RECORD_SIZE;
  // Slices of the held scores, each under its own copy of the accept
  localparam int SCORES_W = $bits(scores_t);
  localparam int SCORES_SLICE = 10;
  // Slices of the beat select, each steered by its own copy of the beat
  localparam int BEAT_WAYS = RECORD_BEATS;
  localparam int BEAT_SLICE = 12;
  localparam int HOLD_BITS = 8;
  localparam int HOLD_COPIES = AXIS_DATA_W / HOLD_BITS;

  typedef logic [FIFO_ADDR_W-1:0] fifo_addr_t;
  typedef logic [FILL_W-1:0] fill_t;

  typedef enum logic [1:0] {
    BEAT_HEAD = 2'd0,
    BEAT_LOW  = 2'd1,
    BEAT_HIGH = 2'd2
  } record_beat_e;

  // Beat 0 of a record
  typedef struct packed {
    logic [SCORE_FIELD_W-1:0] score;
    logic limited;
    logic corrected;
    logic uncorrectable;
    logic pass;
    code_t code;
    bank_t bank;
    class_t class_index;
    logic matched;
    logic zero_82;
    region_t region;
    coord_t coord;
    seq_t seq;
  } record_head_t;

  // Write side
  logic accept;
  logic drop;
  // The bucket target serves the limiter only
  /* verilator lint_off UNUSEDSIGNAL */
  decision_t decision_r;
  /* verilator lint_on UNUSEDSIGNAL */
  scores_t scores_r;
  logic write_active_r;
  logic write_active_nxt;
  record_beat_e write_beat_r;
  record_beat_e write_beat_nxt;
  fifo_addr_t write_pointer_r;
  logic [BEAT_WAYS-1:0][AXIS_DATA_W-1:0] beats;
  logic [AXIS_DATA_W-1:0] write_data;
  record_head_t head;

  // Read side
  logic read;
  logic take;
  logic out_valid_r;
  record_beat_e out_beat_r;
  record_beat_e out_beat_nxt;
  fifo_addr_t read_pointer_r;
  logic [AXIS_DATA_W-1:0] read_data;
  logic [HOLD_COPIES-1:0] fresh_r;
  logic [AXIS_DATA_W-1:0] held_r;
  logic [AXIS_DATA_W-1:0] out_data;

  // Occupancy
  fill_t reserved_r;
  fill_t reserved_nxt;
  fill_t unread_r;
  fill_t unread_nxt;

  logic count_sent_r;
  logic count_dropped_r;

  // Admit a record only when all three beats fit
  // The reservation counts beats from acceptance until the sink takes them,
  // the output beat included, so it never exceeds the RAM depth.
  assign accept = i_decision_valid && !write_active_r && (reserved_r <= ACCEPT_LIMIT);
  assign drop   = i_decision_valid && !accept;

  // Sequence the three beat writes
  always_comb begin
    write_active_nxt = write_active_r;
    write_beat_nxt   = write_beat_r;
    if (accept) begin
      write_active_nxt = 1'b1;
      write_beat_nxt   = BEAT_HEAD;
    end else if (write_active_r) begin
      case (write_beat_r)
        BEAT_HEAD: write_beat_nxt = BEAT_LOW;
        BEAT_LOW:  write_beat_nxt = BEAT_HIGH;
        default: begin
          write_beat_nxt   = BEAT_HEAD;
          write_active_nxt = 1'b0;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_active_r <= 1'b0;
      write_beat_r <= BEAT_HEAD;
      write_pointer_r <= '0;
    end else begin
      write_active_r <= write_active_nxt;
      write_beat_r   <= write_beat_nxt;
      if (write_active_r) begin
        write_pointer_r <= write_pointer_r + 1'b1;
      end
    end
  end

  // Take every decision, and hold the scores of an accepted one for the score beats
  // The head beat is written in the cycle after the accept, straight from the decision
  // register. The scores load a cycle later under registered copies of the accept, in time
  // for the first score beat, so that the accept drives no wide enable.
  always_ff @(posedge i_clk) begin
    decision_r <= i_decision;
  end

  oph_slice_reg #(
    .WIDTH(SCORES_W),
    .SLICE(SCORES_SLICE)
  ) u_scores (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_load_early(accept),
    .i_data      (decision_r.scores),
    .o_data      (scores_r)
  );

  // Lay out the head beat
  always_comb begin
    head = '0;
    head.seq = decision_r.seq;
    head.coord = decision_r.coord;
    head.region = decision_r.region;
    head.class_index = decision_r.class_index;
    head.code = decision_r.code;
    head.bank = decision_r.bank;
    head.pass = decision_r.pass;
    head.corrected = decision_r.corrected;
    head.uncorrectable = decision_r.uncorrectable;
    head.matched = decision_r.matched;
    head.limited = decision_r.limited;
    head.score = SCORE_FIELD_W'(decision_r.score);
  end

  // Lay out the score beats
  assign beats[BEAT_HEAD] = head;

  for (genvar slot = 0; slot < SCORES_PER_BEAT; slot++) begin : gen_score_field
    assign beats[BEAT_LOW][slot*SCORE_FIELD_W+:SCORE_FIELD_W] = SCORE_FIELD_W'(scores_r[slot]);
    assign beats[BEAT_HIGH][slot*SCORE_FIELD_W+:SCORE_FIELD_W] =
        SCORE_FIELD_W'(scores_r[SCORES_PER_BEAT+slot]);
  end

  // Select the beat being written
  oph_slice_mux #(
    .WIDTH(AXIS_DATA_W),
    .SLICE(BEAT_SLICE),
    .WAYS (BEAT_WAYS)
  ) u_beat_select (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_select_load (1'b1),
    .i_select_early(write_beat_nxt),
    .i_data        (beats),
    .o_data        (write_data)
  );

  // Record RAM
  // A read is issued only when the output beat is absent or taken.
  oph_ram_1r1w #(
    .WORDS(RECORD_FIFO_BEATS),
    .WIDTH(AXIS_DATA_W)
  ) u_ram (
    .i_clk          (i_clk),
    .i_read_enable  (read),
    .i_read_address (read_pointer_r),
    .o_read_data    (read_data),
    .i_write_enable (write_active_r),
    .i_write_address(write_pointer_r),
    .i_write_data   (write_data)
  );

  // Refill the output beat
  assign take = out_valid_r && i_rec_tready;
  assign read = (unread_r != '0) && (!out_valid_r || i_rec_tready);

  always_comb begin
    out_beat_nxt = out_beat_r;
    if (take) begin
      case (out_beat_r)
        BEAT_HEAD: out_beat_nxt = BEAT_LOW;
        BEAT_LOW:  out_beat_nxt = BEAT_HIGH;
        default:   out_beat_nxt = BEAT_HEAD;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_beat_r <= BEAT_HEAD;
      read_pointer_r <= '0;
    end else begin
      out_valid_r <= read || (out_valid_r && !i_rec_tready);
      out_beat_r  <= out_beat_nxt;
      if (read) begin
        read_pointer_r <= read_pointer_r + 1'b1;
      end
    end
  end

  // Hold the output beat
  // The register file's output is unknown after a cycle without a read, so the beat comes
  // from the RAM in the cycle after its read and from a copy of itself while it waits. Each
  // copy of the select steers 8 bits, because synthesis may take a select at more than two
  // pins of a bit, and so stays inside the load bound.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= '0;
    end else begin
      fresh_r <= {HOLD_COPIES{read}};
    end
  end

  for (genvar b = 0; b < AXIS_DATA_W; b++) begin : gen_hold
    assign out_data[b] = fresh_r[b/HOLD_BITS] ? read_data[b] : held_r[b];
  end

  always_ff @(posedge i_clk) begin
    held_r <= out_data;
  end

  // Track occupancy
  always_comb begin
    reserved_nxt = reserved_r;
    if (accept) begin
      reserved_nxt = reserved_nxt + RECORD_SIZE;
    end
    if (take) begin
      reserved_nxt = reserved_nxt - 1'b1;
    end

    unread_nxt = unread_r;
    if (write_active_r) begin
      unread_nxt = unread_nxt + 1'b1;
    end
    if (read) begin
      unread_nxt = unread_nxt - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
      unread_r   <= '0;
    end else begin
      reserved_r <= reserved_nxt;
      unread_r   <= unread_nxt;
    end
  end

  // Register the counter pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_sent_r <= 1'b0;
      count_dropped_r <= 1'b0;
    end else begin
      count_sent_r <= take && o_rec_tlast;
      count_dropped_r <= drop;
    end
  end

  assign o_rec_tvalid = out_valid_r;
  assign o_rec_tdata = out_data;
  assign o_rec_tlast = out_beat_r == BEAT_HIGH;
  assign o_count_sent = count_sent_r;
  assign o_count_dropped = count_dropped_r;

  // Assertions
`ifndef SYNTHESIS
  fill_t written;
  fill_t pending;

  assign written = unread_r + fill_t'(out_valid_r);
  assign pending = !write_active_r ? '0 :
      (write_beat_r == BEAT_HEAD) ? fill_t'(RECORD_BEATS) :
      (write_beat_r == BEAT_LOW) ? fill_t'(RECORD_BEATS - 1) : fill_t'(1);

  decision_spacing_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   i_decision_valid |-> !write_active_r)
  else $error("oph_rec: decision while a record is still being written");

  write_room_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   write_active_r |-> written < FIFO_BEATS)
  else $error("oph_rec: write with no free beat");

  no_lost_beat_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   reserved_r == written + pending)
  else $error("oph_rec: beats reserved %0d, held %0d, pending %0d", reserved_r, written, pending);

  occupancy_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      reserved_r <= FIFO_BEATS && unread_r <= FIFO_BEATS)
  else $error("oph_rec: occupancy %0d outside 0 to %0d", reserved_r, RECORD_FIFO_BEATS);

  read_has_data_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   read |-> unread_r != '0)
  else $error("oph_rec: read of an empty RAM");

  stable_while_stalled_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && o_rec_tvalid && !i_rec_tready |=>
      o_rec_tvalid && $stable(
    o_rec_tdata
  ) && $stable(
    o_rec_tlast
  ))
  else $error("oph_rec: record beat changed while stalled");

  whole_records_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      out_beat_r != BEAT_HEAD |-> reserved_r != '0)
  else $error("oph_rec: partial record at the output");

  hold_copies_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   fresh_r == {HOLD_COPIES{fresh_r[0]}})
  else $error("oph_rec: output hold select copies differ");

  // The beat select copies follow the write beat
  beat_select_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      u_beat_select.select_r[0] == write_beat_r)
  else $error("oph_rec: beat select copies differ from the write beat");

  reset_quiet_a :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_rec_tvalid && !o_count_sent && !o_count_dropped)
  else $error("oph_rec: output active after reset");
`endif

endmodule
