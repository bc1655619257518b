// Forney correction of one data byte: e = X * omega(1/X) / lambda'(1/X)
module rga_integ_rsdec_forney
  import rga_integ_pkg::*;
(
    input  logic root,
    input  gf_t  value,
    input  gf_t  slope,
    input  gf_t  locator_power,
    input  gf_t  data,
    output gf_t  corrected
);

  gf_t error_value;

  assign error_value = gf_mul(gf_mul(value, rga_integ_table_pkg::GF_INVERSE[slope]), locator_power);
  assign corrected = data ^ (root ? error_value : '0);

endmodule
