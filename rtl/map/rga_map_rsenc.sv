// RS(80,64) check bytes of one map-table stripe (0x11d, generator 2, first
// root 1, message first). Each check bit is one XOR tree over the message
// bits picked by the integrity unit's generated matrix, which its own
// encoder uses too. The user registers both sides.
module rga_map_rsenc
  import rga_map_pkg::*;
(
    input  map_line_t  message,
    output map_check_t check
);

  always_comb begin
    for (int check_bit = 0; check_bit < MAP_CHECK_BITS; check_bit++) begin
      check[check_bit] = ^(message & rga_integ_table_pkg::RS_CHECK_MASK[check_bit]);
    end
  end

endmodule
