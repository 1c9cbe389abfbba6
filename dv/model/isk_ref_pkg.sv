// Reference function imports
package isk_ref_pkg;
  typedef bit [575:0] isk_val_t;

  import "DPI-C" function void isk_ref_mont_mul(
    input isk_val_t a, input isk_val_t b, input isk_val_t m, input int nw, output isk_val_t r);
  import "DPI-C" function void isk_ref_mprime(input isk_val_t m, output bit [63:0] mprime);
  import "DPI-C" function void isk_ref_alu(
    input int op, input isk_val_t a, input isk_val_t b, input isk_val_t m, input int nw,
    input int imm, output isk_val_t r, output int flags);
  import "DPI-C" function void isk_ref_rand_modulus(input int bits, output isk_val_t m);
  import "DPI-C" function void isk_ref_rand_below(input isk_val_t m, output isk_val_t r);
  import "DPI-C" function int isk_ref_curve_count();
  import "DPI-C" function int isk_ref_curve(
    input int idx, output isk_val_t p, output isk_val_t a, output isk_val_t b,
    output isk_val_t n, output isk_val_t gx, output isk_val_t gy);
  import "DPI-C" function string isk_ref_curve_name(input int nid);
endpackage
