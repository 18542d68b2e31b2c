// Compression reference model

package abz_model_pkg;
  import abz_pkg::*;
  import abz_zlib_dpi_pkg::*;

  // One token: a literal when len is 0, otherwise a match of len bytes back by distance
  typedef struct {
    int unsigned pos;
    int unsigned len;
    int unsigned distance;
  } abz_lz_tok_t;

  `include "abz_deflate_tables.svh"
  `include "abz_bit_writer.svh"
  `include "abz_checksum.svh"
  `include "abz_lz_model.svh"
  `include "abz_tree_model.svh"
  `include "abz_deflate_model.svh"
  `include "abz_stream_checker.svh"
  `include "abz_stream_model.svh"

endpackage
