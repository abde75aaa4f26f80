class cz_ddpcm_model;
  localparam int unsigned MaxSide = 8;
  localparam int unsigned MaxWidth = 32;
  localparam int unsigned MaxImage = MaxSide * MaxSide * MaxWidth;

  typedef logic [MaxImage-1:0] image_t;
  typedef logic [MaxWidth-1:0] value_t;

  int unsigned side;
  int unsigned width;
  int unsigned samples;
  int unsigned quarter_bits;  // kQ
  int unsigned half_bits;  // kH

  int last_pair;  // corner pair of the last HALF encode, -1 for none

  function new(int unsigned side = 8, int unsigned width = 32);
    this.side = side;
    this.width = width;
    samples = side * side;
    quarter_bits = quarter_width(side, width);
    half_bits = half_width(side, width);
  endfunction

  // ===========================================================================
  // FIELD WIDTHS
  // ===========================================================================
  static function int unsigned quarter_width(int unsigned side, int unsigned width);
    int signed spare;
    spare = int'(side * side * width / 4) - int'(3 * width);
    return (spare <= 0) ? 0 : spare / (side * side);
  endfunction

  static function int unsigned half_width(int unsigned side, int unsigned width);
    int signed spare;
    spare = int'(side * side * width / 2) - int'(side * side) - int'(6 * width);
    return (spare <= 0) ? 0 : spare / (side * side);
  endfunction

  function int unsigned quarter_size();
    return samples * width / 4;
  endfunction

  function int unsigned half_size();
    return samples * width / 2;
  endfunction

  function int unsigned raw_size();
    return samples * width;
  endfunction

  // ===========================================================================
  // ARITHMETIC MODULO 2^W
  // ===========================================================================
  function longint unsigned wmask();
    return (longint'(1) << width) - 1;
  endfunction

  function value_t wrap(longint value);
    return value_t'(longint'(value) & longint'(wmask()));
  endfunction

  // Difference read as a signed W-bit number
  function longint signed_value(value_t value);
    longint unsigned bits;
    bits = longint'(value) & wmask();
    if (bits[width-1]) return longint'(bits) - (longint'(1) << width);
    return longint'(bits);
  endfunction

  function bit fits(value_t value, int unsigned bits);
    longint signed_number;
    if (bits == 0) return 0;
    signed_number = signed_value(value);
    return signed_number >= -(longint'(1) << (bits - 1)) &&
        signed_number < (longint'(1) << (bits - 1));
  endfunction

  function value_t sign_extend(longint unsigned field, int unsigned bits);
    longint value;
    value = longint'(field & ((longint'(1) << bits) - 1));
    if (value[bits-1]) value -= longint'(1) << bits;
    return wrap(value);
  endfunction

  // ===========================================================================
  // IMAGE FIELDS
  // ===========================================================================
  static function void put_field(ref image_t image, input int unsigned position,
                                 input int unsigned bits, input longint unsigned value);
    for (int unsigned b = 0; b < bits; b++) image[position+b] = value[b];
  endfunction

  static function longint unsigned get_field(image_t image, int unsigned position,
                                             int unsigned bits);
    longint unsigned value;
    value = 0;
    for (int unsigned b = 0; b < bits; b++) value[b] = image[position+b];
    return value;
  endfunction

  // ===========================================================================
  // ENCODER
  // ===========================================================================
  function void min_max(value_t block[], output value_t minimum, output value_t maximum,
                        output int unsigned min_index, output int unsigned max_index);
    minimum   = block[0];
    maximum   = block[0];
    min_index = 0;
    max_index = 0;
    for (int unsigned p = 1; p < samples; p++) begin
      if (block[p] < minimum) begin
        minimum   = block[p];
        min_index = p;
      end
      if (block[p] > maximum) begin
        maximum   = block[p];
        max_index = p;
      end
    end
  endfunction

  function longint at(value_t block[], int unsigned x, int unsigned y);
    return longint'(block[y*side+x]);
  endfunction

  // Second differences of the QUARTER form; the anchor and step slots hold zero
  function void quarter_residuals(value_t block[], output value_t residual[]);
    residual = new[samples];
    for (int unsigned y = 0; y < side; y++) begin
      for (int unsigned x = 0; x < side; x++) begin
        if ((y == 0 && x < 2) || (y == 1 && x == 0)) residual[y*side+x] = '0;
        else if (y == 0)
          residual[y*side+x] = wrap(
              at(block, x, 0) - 2 * at(block, x - 1, 0) + at(block, x - 2, 0)
          );
        else if (y == 1)
          residual[y*side+x] = wrap(
              at(block, x, 1) - at(block, x, 0) - at(block, x - 1, 1) + at(block, x - 1, 0)
          );
        else
          residual[y*side+x] = wrap(
              at(block, x, y) - 2 * at(block, x, y - 1) + at(block, x, y - 2)
          );
      end
    end
  endfunction

  function bit try_quarter(value_t block[], output image_t image);
    value_t residual[];
    bit ok;
    image = '0;
    quarter_residuals(block, residual);
    ok = 1;
    for (int unsigned p = 0; p < samples; p++) if (!fits(residual[p], quarter_bits)) ok = 0;
    put_field(image, 0, width, block[0]);
    put_field(image, width, width, wrap(longint'(block[1]) - longint'(block[0])));
    put_field(image, 2 * width, width, wrap(longint'(block[side]) - longint'(block[0])));
    for (int unsigned p = 0; p < samples; p++)
    put_field(image, 3 * width + p * quarter_bits, quarter_bits, residual[p]);
    return ok;
  endfunction

  function value_t plane_value(value_t plane_anchor, value_t step_x, value_t step_y, int unsigned x,
                               int unsigned y);
    return wrap(
        longint'(plane_anchor) + longint'(x) * longint'(step_x) + longint'(y) * longint'(step_y));
  endfunction

  // Plane of a corner sample with steps to its inward neighbours, extrapolated to (0,0)
  function void corner_plane(value_t block[], int unsigned corner, output value_t plane_anchor,
                             output value_t step_x, output value_t step_y);
    int unsigned xc;
    int unsigned yc;
    int unsigned anchor;
    xc = corner[0] ? side - 1 : 0;
    yc = corner[1] ? side - 1 : 0;
    anchor = yc * side + xc;
    if (xc == 0) step_x = wrap(longint'(block[anchor+1]) - longint'(block[anchor]));
    else step_x = wrap(longint'(block[anchor]) - longint'(block[anchor-1]));
    if (yc == 0) step_y = wrap(longint'(block[anchor+side]) - longint'(block[anchor]));
    else step_y = wrap(longint'(block[anchor]) - longint'(block[anchor-side]));
    plane_anchor = wrap(longint'(block[anchor]) - longint'(xc) * longint'(step_x) -
                        longint'(yc) * longint'(step_y));
  endfunction

  // Corner pairs in the order the encoder tries them
  static function void corner_pair(int unsigned pair, output int unsigned first,
                                   output int unsigned second);
    case (pair)
      0: begin
        first  = 0;
        second = 1;
      end
      1: begin
        first  = 0;
        second = 2;
      end
      2: begin
        first  = 0;
        second = 3;
      end
      3: begin
        first  = 1;
        second = 2;
      end
      4: begin
        first  = 1;
        second = 3;
      end
      default: begin
        first  = 2;
        second = 3;
      end
    endcase
  endfunction

  function bit try_corners(value_t block[], output image_t image);
    value_t plane_anchor[4];
    value_t step_x[4];
    value_t step_y[4];
    value_t residual[4][];
    bit fit[4][];
    int unsigned first;
    int unsigned second;
    bit covered;
    image = '0;
    for (int unsigned c = 0; c < 4; c++) begin
      corner_plane(block, c, plane_anchor[c], step_x[c], step_y[c]);
      residual[c] = new[samples];
      fit[c] = new[samples];
      for (int unsigned p = 0; p < samples; p++) begin
        residual[c][p] = wrap(
            longint'(block[p]) - longint'(plane_value(
                plane_anchor[c], step_x[c], step_y[c], p % side, p / side))
        );
        fit[c][p] = fits(residual[c][p], half_bits);
      end
    end
    for (int unsigned pair = 0; pair < 6; pair++) begin
      corner_pair(pair, first, second);
      covered = 1;
      for (int unsigned p = 0; p < samples; p++) if (!fit[first][p] && !fit[second][p]) covered = 0;
      if (!covered) continue;
      last_pair = pair;
      put_field(image, 0, width, plane_anchor[first]);
      put_field(image, width, width, step_x[first]);
      put_field(image, 2 * width, width, step_y[first]);
      put_field(image, 3 * width, width, plane_anchor[second]);
      put_field(image, 4 * width, width, step_x[second]);
      put_field(image, 5 * width, width, step_y[second]);
      for (int unsigned p = 0; p < samples; p++) begin
        image[6*width+p] = !fit[first][p];
        put_field(image, 6 * width + samples + p * half_bits, half_bits,
                  fit[first][p] ? residual[first][p] : residual[second][p]);
      end
      return 1;
    end
    return 0;
  endfunction

  function void encode(value_t block[], output blk_state_e state, output image_t image,
                       output value_t minimum, output value_t maximum);
    int unsigned min_index;
    int unsigned max_index;
    for (int unsigned p = 0; p < samples; p++) block[p] = wrap(longint'(block[p]));
    min_max(block, minimum, maximum, min_index, max_index);
    last_pair = -1;

    if (try_quarter(block, image)) begin
      state = BLK_QUARTER;
      return;
    end

    if (try_corners(block, image)) begin
      state = BLK_HALF;
      return;
    end

    state = BLK_RAW;
    image = '0;
    for (int unsigned p = 0; p < samples; p++) put_field(image, p * width, width, block[p]);
  endfunction

  // ===========================================================================
  // DECODER
  // ===========================================================================
  // Serial inverse of the second differences
  function void decode(blk_state_e state, image_t image, output value_t block[]);
    value_t anchor;
    value_t step_x;
    value_t step_y;
    value_t residual[];
    value_t plane_anchor[2];
    value_t steps_x[2];
    value_t steps_y[2];
    int unsigned s;
    block = new[samples];
    case (state)
      BLK_QUARTER: begin
        anchor   = value_t'(get_field(image, 0, width));
        step_x   = value_t'(get_field(image, width, width));
        step_y   = value_t'(get_field(image, 2 * width, width));
        residual = new[samples];
        for (int unsigned p = 0; p < samples; p++)
        residual[p] =
            sign_extend(get_field(image, 3 * width + p * quarter_bits, quarter_bits), quarter_bits);
        block[0] = anchor;
        block[1] = wrap(longint'(anchor) + longint'(step_x));
        for (int unsigned x = 2; x < side; x++)
        block[x] = wrap(longint'(residual[x]) + 2 * longint'(block[x-1]) - longint'(block[x-2]));
        block[side] = wrap(longint'(anchor) + longint'(step_y));
        for (int unsigned x = 1; x < side; x++)
        block[side+x] = wrap(longint'(residual[side+x]) + longint'(block[x])
                             + longint'(block[side+x-1]) - longint'(block[x-1]));
        for (int unsigned y = 2; y < side; y++)
        for (int unsigned x = 0; x < side; x++)
        block[y*side+x] = wrap(longint'(residual[y*side+x]) + 2 * longint'(block[(y-1)*side+x])
                               - longint'(block[(y-2)*side+x]));
      end
      BLK_HALF: begin
        for (int unsigned k = 0; k < 2; k++) begin
          plane_anchor[k] = value_t'(get_field(image, (3 * k) * width, width));
          steps_x[k] = value_t'(get_field(image, (3 * k + 1) * width, width));
          steps_y[k] = value_t'(get_field(image, (3 * k + 2) * width, width));
        end
        for (int unsigned p = 0; p < samples; p++) begin
          s = image[6*width+p];
          block[p] = wrap(
              longint'(plane_value(
                  plane_anchor[s], steps_x[s], steps_y[s], p % side, p / side
              )) + longint'(sign_extend(
                  get_field(image, 6 * width + samples + p * half_bits, half_bits), half_bits))
          );
        end
      end
      default: begin
        for (int unsigned p = 0; p < samples; p++)
        block[p] = value_t'(get_field(image, p * width, width));
      end
    endcase
  endfunction

  // Closed form of the QUARTER decode, a plane plus a narrow correction
  function value_t quarter_closed_form(image_t image, int unsigned x, int unsigned y);
    longint correction;
    longint row_sum;
    longint residual;
    correction = 0;
    for (int unsigned k = 2; k <= x; k++)
    correction += longint'(x - k + 1) * signed_value(
        sign_extend(get_field(image, 3 * width + k * quarter_bits, quarter_bits), quarter_bits)
    );
    row_sum = 0;
    for (int unsigned k = 1; k <= x && y > 0; k++)
    row_sum += signed_value(
        sign_extend(
            get_field(image, 3 * width + (side + k) * quarter_bits, quarter_bits), quarter_bits)
    );
    correction += longint'(y) * row_sum;
    for (int unsigned k = 2; k <= y; k++) begin
      residual = signed_value(
          sign_extend(
              get_field(
                  image, 3 * width + (k * side + x) * quarter_bits, quarter_bits
              ),
              quarter_bits)
      );
      correction += longint'(y - k + 1) * residual;
    end
    return wrap(
        longint'(get_field(
            image, 0, width
        )) + longint'(x) * longint'(get_field(
            image, width, width
        )) + longint'(y) * longint'(get_field(
            image, 2 * width, width)) + correction
    );
  endfunction

endclass
