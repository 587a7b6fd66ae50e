// Decoder testbench

module oph_tb_ecc
  import oph_pkg::*;
#(
  parameter int NUM_LANES = NUM_LANES_FULL
);

  localparam int MAX_PRINTS = 20;
  localparam int PROGRESS_STEP = 10000;
  localparam int KIND_WORD = 0;
  localparam int KIND_SYNDROME = 1;
  localparam int NUM_SYNDROMES = 1 << ECC_CHECK_W;
  localparam int WORD_MAX_W = NODE_DATA_W + ECC_CHECK_W;

  typedef logic [WORD_MAX_W-1:0] stored_t;

  // One line of the vector file
  typedef struct {
    int kind;
    int width;
    stored_t stored;
    stored_t error;
    ecc_check_t syndrome;
    int status;
    ecc_data_t flip;
    ecc_data_t corrected;
  } vector_t;

  // Functions under test, for the failure summary
  typedef enum int {
    CHECK_ENCODE,
    CHECK_NODE_ENCODE,
    CHECK_LEAF_ENCODE,
    CHECK_SYNDROME,
    CHECK_CLASSIFY,
    CHECK_FLIP_MASK,
    NUM_CHECKS
  } check_e;

  // Vectors checked, by data width and number of flipped bits
  int checked_node[4];
  int checked_leaf[4];
  int checked_syndromes[2];
  int failed[NUM_CHECKS];
  int failures = 0;
  int prints = 0;

  function automatic void fail(input string message, input check_e check = NUM_CHECKS);
    failures++;
    if (check != NUM_CHECKS) failed[check]++;
    if (prints < MAX_PRINTS) $error("%s", message);
    else if (prints == MAX_PRINTS) $error("further mismatches not shown");
    prints++;
  endfunction

  function automatic string check_name(input check_e check);
    case (check)
      CHECK_ENCODE: return "ecc_encode";
      CHECK_NODE_ENCODE: return "node_encode";
      CHECK_LEAF_ENCODE: return "leaf_encode";
      CHECK_SYNDROME: return "ecc_syndrome";
      CHECK_CLASSIFY: return "ecc_classify";
      CHECK_FLIP_MASK: return "ecc_flip_mask";
      default: return "other";
    endcase
  endfunction

  function automatic ecc_data_t data_mask(input int width);
    return ecc_data_t'((longint'(1) << width) - 1);
  endfunction

  function automatic string describe(input vector_t vector);
    return $sformatf("width %0d stored %h error %h", vector.width, vector.stored, vector.error);
  endfunction

  // Check the encoders on the clean word of a vector
  function automatic void check_encode(input vector_t vector);
    ecc_data_t data;
    ecc_check_t check;
    node_word_t node;
    leaf_word_t leaf;
    data  = ecc_data_t'(vector.stored) & data_mask(vector.width);
    check = ecc_check_t'(vector.stored >> vector.width);
    if (ecc_encode(data) !== check) begin
      fail($sformatf(
           "%s: ecc_encode gives %h, expected %h", describe(vector), ecc_encode(data), check),
           CHECK_ENCODE);
    end
    if (vector.width == NODE_DATA_W) begin
      node = node_encode(node_data_t'(data));
      if (node !== node_word_t'(vector.stored)) begin
        fail($sformatf("%s: node_encode gives %h", describe(vector), node), CHECK_NODE_ENCODE);
      end
    end else begin
      leaf = leaf_encode(data[LEAF_W-1:0]);
      if (leaf !== leaf_word_t'(vector.stored)) begin
        fail($sformatf("%s: leaf_encode gives %h", describe(vector), leaf), CHECK_LEAF_ENCODE);
      end
    end
  endfunction

  // Decode the received word of a vector and compare every result
  function automatic void check_decode(input vector_t vector);
    stored_t received;
    ecc_data_t data;
    ecc_check_t check;
    ecc_check_t syndrome;
    ecc_status_e status;
    ecc_data_t flip;
    ecc_data_t corrected;
    received = vector.stored ^ vector.error;
    data = ecc_data_t'(received) & data_mask(vector.width);
    check = ecc_check_t'(received >> vector.width);
    syndrome = ecc_syndrome(data, check);
    status = ecc_classify(syndrome, vector.width);
    flip = ecc_flip_mask(syndrome, vector.width);
    corrected = data ^ flip;
    if (syndrome !== vector.syndrome) begin
      fail($sformatf(
           "%s: ecc_syndrome gives %h, expected %h", describe(vector), syndrome, vector.syndrome
           ),
           CHECK_SYNDROME);
    end
    if (int'(status) != vector.status) begin
      fail($sformatf(
           "%s: ecc_classify of syndrome %h gives %0d, expected %0d",
           describe(
             vector
           ),
           syndrome,
           status,
           vector.status
           ),
           CHECK_CLASSIFY);
    end
    if (flip !== vector.flip || corrected !== vector.corrected) begin
      fail($sformatf(
           "%s: ecc_flip_mask of syndrome %h gives %h, corrected data %h, expected %h and %h",
           describe(
             vector
           ),
           syndrome,
           flip,
           corrected,
           vector.flip,
           vector.corrected
           ),
           CHECK_FLIP_MASK);
    end
  endfunction

  // Classify a bare syndrome
  function automatic void check_syndrome(input vector_t vector);
    ecc_status_e status;
    ecc_data_t flip;
    status = ecc_classify(vector.syndrome, vector.width);
    flip   = ecc_flip_mask(vector.syndrome, vector.width);
    if (int'(status) != vector.status) begin
      fail($sformatf(
           "width %0d syndrome %h: ecc_classify gives %0d, expected %0d",
           vector.width,
           vector.syndrome,
           status,
           vector.status
           ),
           CHECK_CLASSIFY);
    end
    if (flip !== vector.flip) begin
      fail($sformatf(
           "width %0d syndrome %h: ecc_flip_mask gives %h, expected %h",
           vector.width,
           vector.syndrome,
           flip,
           vector.flip
           ),
           CHECK_FLIP_MASK);
    end
  endfunction

  function automatic void count_vector(input vector_t vector);
    int flipped;
    if (vector.kind == KIND_SYNDROME) begin
      if (vector.width == NODE_DATA_W) checked_syndromes[0]++;
      else checked_syndromes[1]++;
      return;
    end
    flipped = $countones(vector.error);
    if (flipped > 3) flipped = 3;
    if (vector.width == NODE_DATA_W) checked_node[flipped]++;
    else checked_leaf[flipped]++;
  endfunction

  initial begin
    string dir;
    string test;
    string path;
    int file;
    int expected_count;
    int count;
    int fields;
    vector_t vector;

    if (!$value$plusargs("TEST=%s", test)) test = "ecc_decoder";
    if (!$value$plusargs("DIR=%s", dir)) dir = ".";
    path = {dir, "/ecc_vectors.txt"};
    $display("tb: test %s at NUM_LANES %0d, vectors from %s", test, NUM_LANES, path);
    foreach (checked_node[i]) begin
      checked_node[i] = 0;
      checked_leaf[i] = 0;
    end
    foreach (checked_syndromes[i]) checked_syndromes[i] = 0;
    foreach (failed[i]) failed[i] = 0;

    // Read the vector count, then every vector
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "tb: cannot open %s", path);
    if ($fscanf(file, "%d", expected_count) != 1) $fatal(1, "tb: %s has no vector count", path);
    count = 0;
    forever begin
      int unsigned raw[8];
      fields = $fscanf(
          file,
          "%h %h %h %h %h %h %h %h",
          raw[0],
          raw[1],
          raw[2],
          raw[3],
          raw[4],
          raw[5],
          raw[6],
          raw[7]
      );
      if (fields <= 0) break;
      if (fields != 8) begin
        fail($sformatf("vector %0d has %0d fields", count + 1, fields));
        break;
      end
      vector.kind = int'(raw[0]);
      vector.width = int'(raw[1]);
      vector.stored = stored_t'(raw[2]);
      vector.error = stored_t'(raw[3]);
      vector.syndrome = ecc_check_t'(raw[4]);
      vector.status = int'(raw[5]);
      vector.flip = ecc_data_t'(raw[6]);
      vector.corrected = ecc_data_t'(raw[7]);
      if (vector.width != NODE_DATA_W && vector.width != LEAF_W) begin
        fail($sformatf("vector %0d has data width %0d", count + 1, vector.width));
        continue;
      end

      // Check one vector
      if (vector.kind == KIND_WORD) begin
        if (vector.error == '0) check_encode(vector);
        check_decode(vector);
      end else if (vector.kind == KIND_SYNDROME) begin
        check_syndrome(vector);
      end else begin
        fail($sformatf("vector %0d has kind %0d", count + 1, vector.kind));
      end
      count_vector(vector);
      count++;
      if (count % PROGRESS_STEP == 0) begin
        $display("tb: %0d of %0d vectors checked, %0d failures", count, expected_count,
                 failures);
      end
    end
    $fclose(file);

    // Check that the file held every kind of vector
    if (count != expected_count) begin
      fail($sformatf("read %0d vectors, the file announces %0d", count, expected_count));
    end
    for (int flipped = 0; flipped < 4; flipped++) begin
      if (checked_node[flipped] == 0 || checked_leaf[flipped] == 0) begin
        fail($sformatf("no vector with %0d flipped bits for one of the word kinds", flipped));
      end
    end
    if (checked_syndromes[0] != NUM_SYNDROMES || checked_syndromes[1] != NUM_SYNDROMES) begin
      fail($sformatf("syndrome vectors %0d and %0d, expected %0d each", checked_syndromes[0],
                     checked_syndromes[1], NUM_SYNDROMES));
    end
    $display("tb: node words: %0d clean, %0d single, %0d double, %0d triple", checked_node[0],
             checked_node[1], checked_node[2], checked_node[3]);
    $display("tb: leaf words: %0d clean, %0d single, %0d double, %0d triple", checked_leaf[0],
             checked_leaf[1], checked_leaf[2], checked_leaf[3]);
    $display("tb: %0d syndromes of each width", NUM_SYNDROMES);
    for (int check = 0; check < NUM_CHECKS; check++) begin
      $display("tb: %0s: %0d failures", check_name(check_e'(check)), failed[check]);
    end
    if (failures == 0 && count > 0) $display("TEST PASSED");
    else $display("TEST FAILED, %0d checks failed", failures);
    $finish;
  end

endmodule
