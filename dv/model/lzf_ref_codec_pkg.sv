// Reference line codec, imported from C
package lzf_ref_codec_pkg;

  // Half status codes returned by lzf_ref_decode
  localparam int REF_CLEAN = 0;
  localparam int REF_CORR = 1;
  localparam int REF_UNCORR = 2;

  import "DPI-C" function void lzf_ref_encode(
    input bit [511:0] data,
    input bit [7:0] flags,
    input bit fmt,
    output bit [583:0] levels
  );

  import "DPI-C" function void lzf_ref_decode(
    input bit [583:0] levels,
    input bit region_fmt,
    output bit [511:0] data,
    output int odd_status,
    output int even_status,
    output int even_bits,
    output bit fmt,
    output bit [7:0] flags
  );

endpackage
