// Entry select and merge of one request into its map line at stage C
module rga_map_merge
  import rga_pkg::*;
  import rga_map_pkg::*;
(
    input  map_line_t                          map_merge_line_c,
    input  map_op_e                            map_merge_op_c,
    input  logic       [ENTRY_INDEX_WIDTH-1:0] map_merge_index_c,
    input  map_entry_t                         map_merge_request_entry_c,
    input  logic                               map_merge_final_c,
    output map_entry_t                         merge_map_entry_c,
    output logic                               merge_map_applied_c,
    output logic                               merge_map_write_c,
    output map_line_t                          merge_map_line_c
);

  typedef logic [MAP_ENTRIES_PER_STRIPE-1:0][MAP_ENTRY_BYTES*8-1:0] line_words_t;

  line_words_t words;
  line_words_t new_words;
  map_entry_t entry;
  map_entry_t new_entry;
  logic location_match;

  assign words = line_words_t'(map_merge_line_c);
  assign entry = map_entry_t'(words[map_merge_index_c]);
  assign location_match = (entry.mode != MODE_ZERO) && (entry.sub == map_merge_request_entry_c.sub) &&
      (entry.start_stripe == map_merge_request_entry_c.start_stripe);

  // A poison request on a raw page leaves the entry alone and is answered
  // with the raw entry, so the caller can start the fill and eviction
  always_comb begin
    new_entry = entry;
    merge_map_applied_c = 1'b0;
    case (map_merge_op_c)
      MAP_OP_COMMIT: begin
        new_entry = map_merge_request_entry_c;
        merge_map_applied_c = 1'b1;
      end
      MAP_OP_ZERO: begin
        new_entry = '0;
        merge_map_applied_c = 1'b1;
      end
      MAP_OP_POISON: begin
        merge_map_applied_c = location_match;
        new_entry.poison = location_match && (entry.mode != MODE_RAW);
      end
      default: begin
        merge_map_applied_c = 1'b0;
      end
    endcase
    merge_map_write_c = map_merge_final_c && merge_map_applied_c &&
        ((map_merge_op_c != MAP_OP_POISON) || (entry.mode != MODE_RAW));
    new_words = words;
    new_words[map_merge_index_c] = new_entry;
  end

  assign merge_map_entry_c = entry;
  assign merge_map_line_c  = map_line_t'(new_words);

endmodule
