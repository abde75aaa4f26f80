// Sizes and field positions of the DDPCM block formats as functions of the block side and sample width.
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

  function automatic int unsigned index_width(int unsigned count);
    return (count > 1) ? $clog2(count) : 1;
  endfunction

  // ===========================================================================
  // FIELDS
  // ===========================================================================
  // QUARTER: anchor, row step, column step, then one residual per sample
  function automatic int unsigned quarter_residual_width(int unsigned side, int unsigned width);
    return (quarter_bits(side, width) - 3 * width) / samples(side);
  endfunction

  function automatic int unsigned quarter_residual_base(int unsigned width);
    return 3 * width;
  endfunction

  // HALF: anchor and steps of side 0 and side 1, side mask, one residual per sample
  function automatic int unsigned half_residual_width(int unsigned side, int unsigned width);
    return (half_bits(side, width) - samples(side) - 6 * width) / samples(side);
  endfunction

  function automatic int unsigned half_mask_base(int unsigned width);
    return 6 * width;
  endfunction

  function automatic int unsigned half_residual_base(int unsigned side, int unsigned width);
    return 6 * width + samples(side);
  endfunction

  // Candidate X compares the top ExponentWidth + 1 bits with the maximum
  function automatic int unsigned exponent_width(int unsigned width);
    return width / 4;
  endfunction

  // Largest weight of a QUARTER residual in the decoded correction
  function automatic int unsigned correction_weight(int unsigned side);
    return (side - 1) * (2 * side - 3);
  endfunction

  // Signed width that holds every QUARTER correction, one bit spare
  function automatic int unsigned correction_width(int unsigned side, int unsigned width);
    int unsigned bits;
    bits = quarter_residual_width(side, width) + $clog2(correction_weight(side)) + 1;
    return (bits < width) ? bits : width;
  endfunction

  // ===========================================================================
  // PIPELINE DEPTHS
  // ===========================================================================
  // Encoder QUARTER: residuals with their fit
  function automatic int unsigned quarter_latency();
    return 1;
  endfunction

  // Encoder HALF: steps, row bases, residuals with their fit
  function automatic int unsigned half_latency();
    return 3;
  endfunction

  // Decoder QUARTER correction: first sums, second sums
  function automatic int unsigned correction_latency();
    return 2;
  endfunction

  // ===========================================================================
  // BOUNDS TREES
  // ===========================================================================
  // Every node compares its four inputs pairwise in one stage
  function automatic int unsigned bounds_radix();
    return 4;
  endfunction

  // Inputs left after a number of tree levels
  function automatic int unsigned bounds_count(int unsigned count, int unsigned level);
    int unsigned n = count;
    for (int unsigned l = 0; l < level; l++) n = (n + bounds_radix() - 1) / bounds_radix();
    return n;
  endfunction

  // Levels, one register stage each, down to a single node
  function automatic int unsigned bounds_latency(int unsigned count);
    int unsigned levels = 0;
    int unsigned n = count;
    while (n > 1) begin
      n = (n + bounds_radix() - 1) / bounds_radix();
      levels++;
    end
    return levels;
  endfunction

endpackage
