// Feature stream source

module oph_tb_stream
  import oph_pkg::*;
  import oph_tb_top_pkg::*;
(
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  input  longint                   i_cycle,
  output logic                     o_tvalid,
  input  logic                     i_tready,
  output logic   [AXIS_DATA_W-1:0] o_tdata,
  output logic   [FEAT_USER_W-1:0] o_tuser,
  output logic                     o_tlast,
  output int                       o_index,
  output int                       o_outcome,
  output int                       o_beat
);

  timeunit 1ps; timeprecision 1ps;

  localparam int MAX_BEATS = 64;
  localparam int DRIVE_SKEW_PS = 1;

  int file = 0;
  bit have_line = 0;
  int line_segment;
  int line_outcome;
  int line_beats;
  logic [31:0] line_mask;
  int line_gap[MAX_BEATS];
  region_t line_region;
  logic [COORD_W-1:0] line_coord;
  logic [NUM_FEATURES-1:0] line_invalid;
  logic [NUM_FEATURES*FEATURE_W-1:0] line_features;
  int line_index = -1;

  // Progress seen by the tests
  int current_index = -1;
  int current_beat = -1;
  bit playing = 0;
  bit abort_request = 0;
  int beats_sent = 0;
  int errors = 0;
  logic reset_sampled = 1'b0;

  always @(posedge i_clk) reset_sampled <= i_rst_n;

  task automatic open_file(input string path);
    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "stream: cannot open %s", path);
    end
    read_line();
  endtask

  // Read the next event line
  task automatic read_line();
    int count;
    have_line = 0;
    count = $fscanf(file, "%d %d %d %h", line_segment, line_outcome, line_beats, line_mask);
    if (count != 4) return;
    if (line_beats < 1 || line_beats > MAX_BEATS) begin
      $fatal(1, "stream: event line with %0d beats", line_beats);
    end
    for (int b = 0; b < line_beats; b++) begin
      count = $fscanf(file, "%d", line_gap[b]);
    end
    count = $fscanf(file, "%d %h %h %h", line_region, line_coord, line_invalid, line_features);
    if (count != 4) begin
      $fatal(1, "stream: short event line %0d", line_index + 1);
    end
    line_index++;
    have_line = 1;
  endtask

  function automatic logic [AXIS_DATA_W-1:0] beat_data(input int beat);
    int base;
    base = (beat % BEATS_PER_EVENT) * FEATURES_PER_BEAT;
    return line_features[base*FEATURE_W+:AXIS_DATA_W];
  endfunction

  function automatic logic [FEAT_USER_W-1:0] beat_user(input int beat);
    logic [FEAT_USER_W-1:0] user;
    user = FEAT_USER_W'({$urandom, $urandom});
    user[USER_INVALID_LSB+:FEATURES_PER_BEAT] =
        line_invalid[(beat % BEATS_PER_EVENT)*FEATURES_PER_BEAT+:FEATURES_PER_BEAT];
    if (beat == 0) begin
      user[USER_REGION_LSB+:REGION_W] = line_region;
      user[USER_COORD_LSB+:COORD_W]   = line_coord;
    end
    return user;
  endfunction

  // Drive junk while idle
  task automatic idle();
    o_tvalid <= 1'b0;
    o_tdata  <= {$urandom, $urandom, $urandom, $urandom};
    o_tuser  <= FEAT_USER_W'({$urandom, $urandom});
    o_tlast  <= 1'($urandom_range(1));
    o_beat   <= -1;
  endtask

  // Play every line of a segment, the first beat at start_cycle when given
  // The request starts a skew after an edge, where i_cycle already counts that edge, and every
  // later step starts at an edge. The outputs keep their last beat at the end, for the server
  // to assign next.
  task automatic do_play(input int segment, input longint start_cycle);
    bit first;
    bit skewed;
    first   = 1;
    skewed  = 1;
    playing = 1;
    while (have_line && line_segment == segment && !abort_request) begin
      for (int b = 0; b < line_beats && !abort_request; b++) begin
        if (first && start_cycle >= 0) begin
          while (i_cycle + longint'(!skewed) < start_cycle) begin
            idle();
            @(posedge i_clk);
            skewed = 0;
          end
        end else begin
          for (int g = 0; g < line_gap[b]; g++) begin
            idle();
            @(posedge i_clk);
            skewed = 0;
          end
        end
        first = 0;
        o_tvalid <= 1'b1;
        o_tdata <= beat_data(b);
        o_tuser <= beat_user(b);
        o_tlast <= line_mask[b];
        o_index <= line_index;
        o_outcome <= line_outcome;
        o_beat <= b;
        current_index = line_index;
        current_beat  = b;
        @(posedge i_clk);
        skewed = 0;
        if (!i_tready && i_rst_n && reset_sampled) begin
          $error("stream: TREADY low outside reset at cycle %0d", i_cycle);
          errors++;
        end
        beats_sent++;
      end
      read_line();
    end

    // Drop the rest of an aborted segment
    if (abort_request) begin
      while (have_line && line_segment == segment) read_line();
    end
    playing = 0;
  endtask

  // Requests served by one process, so each call site stays small
  int play_posted = 0;
  int play_served = 0;
  int play_segment_q[$];
  longint play_start_q[$];
  event play_done;

  function automatic bit busy();
    return playing || play_posted > play_served;
  endfunction

  // Play one segment
  task automatic play_segment(input int segment, input longint start_cycle = -1);
    int ticket;
    ticket = play_posted;
    play_segment_q.push_back(segment);
    play_start_q.push_back(start_cycle);
    play_posted++;
    while (play_served <= ticket) @(play_done);
  endtask

  // Serve the requests and drive every output from this one process
  // A request that follows another at once is posted in the time step of the other's last edge,
  // where its first beat and the idle values that end the other would both be assigned, and
  // simulators differ in which of two such assignments they keep. Each request is therefore
  // taken up a skew after the step of its post, and the idle values are assigned only when no
  // request follows.
  initial begin
    o_tvalid = 1'b0;
    o_tdata = '0;
    o_tuser = '0;
    o_tlast = 1'b0;
    o_index = -1;
    o_outcome = OUTCOME_DYNAMIC;
    o_beat = -1;
    forever begin
      wait (play_posted > play_served);
      #(DRIVE_SKEW_PS);
      do_play(play_segment_q.pop_front(), play_start_q.pop_front());
      play_served++;
      ->play_done;

      // Go idle unless the next request was posted in the step of the last edge
      #(DRIVE_SKEW_PS);
      if (play_posted == play_served) idle();
    end
  end

  // Skip a segment without playing it
  task automatic skip_segment(input int segment);
    while (have_line && line_segment == segment) read_line();
  endtask

endmodule
