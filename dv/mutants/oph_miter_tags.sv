// Flat view of the slot tag tables

module oph_miter_tags
  import oph_pkg::*;
(
  input slot_tag_t [NUM_SLOTS-1:0] i_tags[NUM_BANKS]
);

  slot_tag_t [NUM_BANKS-1:0][NUM_SLOTS-1:0] flat;

  // Pack the tables so that the miter can compare them
  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank
    assign flat[b] = i_tags[b];
  end

endmodule
