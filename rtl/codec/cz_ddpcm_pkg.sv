// Sizes of the DDPCM codec as functions of the block side and sample width.
package cz_ddpcm_pkg;

  // ===========================================================================
  // BLOCK GEOMETRY
  // ===========================================================================
  function automatic int unsigned samples(int unsigned side);
    return side * side;
  endfunction

  function automatic int unsigned block_bits(int unsigned side, int unsigned width);
    return side * side * width;
  endfunction

  // Four chunks per block: QUARTER fills one, HALF two, RAW four
  function automatic int unsigned chunk_bits(int unsigned side, int unsigned width);
    return block_bits(side, width) / 4;
  endfunction

  function automatic int unsigned quarter_bits(int unsigned side, int unsigned width);
    return chunk_bits(side, width);
  endfunction

  function automatic int unsigned half_bits(int unsigned side, int unsigned width);
    return 2 * chunk_bits(side, width);
  endfunction

  // Levels of a pairwise tree over count inputs
  function automatic int unsigned tree_levels(int unsigned count);
    int unsigned levels = 0;
    int unsigned n = count;
    while (n > 1) begin
      n = (n + 1) / 2;
      levels++;
    end
    return levels;
  endfunction

  // Inputs left at a tree level
  function automatic int unsigned tree_count(int unsigned count, int unsigned level);
    int unsigned n = count;
    for (int unsigned l = 0; l < level; l++) n = (n + 1) / 2;
    return n;
  endfunction

  // Minimum and maximum tree: pair compare, then one tree each
  function automatic int unsigned minmax_latency(int unsigned count);
    return tree_levels(count);
  endfunction

endpackage
