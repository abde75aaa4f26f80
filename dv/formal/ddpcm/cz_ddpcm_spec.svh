// Compressed block formats written from the specification, for the formal harnesses.
// The including module declares Side and Width and imports cz_pkg.

localparam int unsigned SpecCount = Side * Side;
localparam int unsigned SpecBlockWidth = SpecCount * Width;
localparam int unsigned SpecChunk = SpecCount * Width / 4;
localparam int unsigned SpecQuarterWidth = (SpecChunk - 3 * Width) / SpecCount;  // kQ
localparam int unsigned SpecHalfWidth = (2 * SpecChunk - SpecCount - 6 * Width) / SpecCount;  // kH
localparam int unsigned SpecMaskBase = 6 * Width;
localparam int unsigned SpecHalfBase = 6 * Width + SpecCount;

// A residual keeps only its low bits, so the upper bits of a difference go unused
// verilator lint_off UNUSEDSIGNAL

typedef logic [Width-1:0] spec_value_t;
typedef logic [SpecCount-1:0][Width-1:0] spec_block_t;
typedef logic [SpecBlockWidth-1:0] spec_image_t;

typedef struct packed {
  spec_value_t a;
  spec_value_t dx;
  spec_value_t dy;
} spec_plane_t;

typedef struct packed {
  blk_state_e  state;
  spec_image_t image;
} spec_code_t;

// Small products as repeated sums. A solver keeps sums as linear terms, while
// a product by a power of two would be read as a shift.
function automatic spec_value_t spec_times(spec_value_t value, int factor);
  spec_value_t sum;
  sum = '0;
  for (int k = 0; k < Side; k++) begin
    if (k < factor) sum += value;
  end
  return sum;
endfunction

// ===========================================================================
// RESIDUAL FIELDS
// ===========================================================================
function automatic spec_value_t spec_widen_quarter(logic [SpecQuarterWidth-1:0] field);
  return spec_value_t'(signed'(field));
endfunction

function automatic spec_value_t spec_widen_half(logic [SpecHalfWidth-1:0] field);
  return spec_value_t'(signed'(field));
endfunction

// Signed value in -2^(k-1) .. 2^(k-1) - 1
function automatic bit spec_fits_quarter(spec_value_t value);
  return spec_widen_quarter(value[SpecQuarterWidth-1:0]) == value;
endfunction

function automatic bit spec_fits_half(spec_value_t value);
  return spec_widen_half(value[SpecHalfWidth-1:0]) == value;
endfunction

// ===========================================================================
// QUARTER
// ===========================================================================
// Positions 0, 1 and N hold no residual
function automatic bit spec_quarter_slot(int unsigned p);
  return !(p == 0 || p == 1 || p == Side);
endfunction

function automatic spec_plane_t spec_quarter_plane(spec_block_t z);
  spec_plane_t plane;
  plane.a  = z[0];
  plane.dx = z[1] - z[0];
  plane.dy = z[Side] - z[0];
  return plane;
endfunction

function automatic spec_value_t spec_quarter_residual(spec_block_t z, int x, int y);
  if (y == 0) return z[x] - spec_times(z[x-1], 2) + z[x-2];
  if (y == 1) return z[Side+x] - z[x] - z[Side+x-1] + z[x-1];
  return z[y*Side+x] - spec_times(z[(y-1)*Side+x], 2) + z[(y-2)*Side+x];
endfunction

// z(x, y) = A + x DX + y DY + S(x) + y T(x) + C(x, y), e indexed by sample
function automatic spec_block_t spec_closed_form(spec_plane_t plane,
                                                 logic [SpecCount-1:0][Width-1:0] e);
  spec_block_t z;
  for (int y = 0; y < Side; y++) begin
    for (int x = 0; x < Side; x++) begin
      spec_value_t sum;
      sum = plane.a + spec_times(plane.dx, x) + spec_times(plane.dy, y);
      for (int k = 2; k <= x; k++) sum += spec_times(e[k], x - k + 1);
      for (int k = 1; k <= x; k++) sum += spec_times(e[Side+k], y);
      for (int k = 2; k <= y; k++) sum += spec_times(e[k*Side+x], y - k + 1);
      z[y*Side+x] = sum;
    end
  end
  return z;
endfunction

// ===========================================================================
// HALF
// ===========================================================================
// Corners 0 (0, 0), 1 (N-1, 0), 2 (0, N-1), 3 (N-1, N-1)
function automatic spec_plane_t spec_corner_plane(spec_block_t z, int corner);
  spec_plane_t plane;
  int xc, yc;
  xc = (corner % 2 == 1) ? Side - 1 : 0;
  yc = (corner / 2 == 1) ? Side - 1 : 0;
  plane.dx = (xc == 0) ? z[yc*Side+1] - z[yc*Side] : z[yc*Side+Side-1] - z[yc*Side+Side-2];
  plane.dy = (yc == 0) ? z[Side+xc] - z[xc] : z[(Side-1)*Side+xc] - z[(Side-2)*Side+xc];
  plane.a = z[yc*Side+xc] - spec_times(plane.dx, xc) - spec_times(plane.dy, yc);
  return plane;
endfunction

function automatic spec_value_t spec_plane_at(spec_plane_t plane, int x, int y);
  return plane.a + spec_times(plane.dx, x) + spec_times(plane.dy, y);
endfunction

// Pairs in the order they are tried
function automatic int spec_pair_first(int pair);
  case (pair)
    0, 1, 2: return 0;
    3, 4: return 1;
    default: return 2;
  endcase
endfunction

function automatic int spec_pair_second(int pair);
  case (pair)
    0: return 1;
    1, 3: return 2;
    default: return 3;
  endcase
endfunction

// Sample p fits one of the two corners of the pair
function automatic bit spec_pair_covers_sample(spec_block_t z, int pair, int p);
  spec_plane_t side0, side1;
  side0 = spec_corner_plane(z, spec_pair_first(pair));
  side1 = spec_corner_plane(z, spec_pair_second(pair));
  return spec_fits_half(
      z[p] - spec_plane_at(side0, p % Side, p / Side)
  ) || spec_fits_half(
      z[p] - spec_plane_at(side1, p % Side, p / Side)
  );
endfunction

// First covering pair, or 6 when none covers the block
function automatic int spec_half_pair(spec_block_t z);
  logic [3:0][SpecCount-1:0] fit;
  for (int c = 0; c < 4; c++) begin
    spec_plane_t plane;
    plane = spec_corner_plane(z, c);
    for (int p = 0; p < SpecCount; p++) begin
      fit[c][p] = spec_fits_half(z[p] - spec_plane_at(plane, p % Side, p / Side));
    end
  end
  for (int pair = 0; pair < 6; pair++) begin
    if (&(fit[spec_pair_first(pair)] | fit[spec_pair_second(pair)])) return pair;
  end
  return 6;
endfunction

function automatic spec_image_t spec_half_image(spec_block_t z, int pair);
  spec_image_t image;
  spec_plane_t side0, side1;
  side0 = spec_corner_plane(z, spec_pair_first(pair));
  side1 = spec_corner_plane(z, spec_pair_second(pair));
  image = '0;
  image[0+:Width] = side0.a;
  image[Width+:Width] = side0.dx;
  image[2*Width+:Width] = side0.dy;
  image[3*Width+:Width] = side1.a;
  image[4*Width+:Width] = side1.dx;
  image[5*Width+:Width] = side1.dy;
  for (int p = 0; p < SpecCount; p++) begin
    spec_value_t r0, r1;
    r0 = z[p] - spec_plane_at(side0, p % Side, p / Side);
    r1 = z[p] - spec_plane_at(side1, p % Side, p / Side);
    image[SpecMaskBase+p] = !spec_fits_half(r0);
    image[SpecHalfBase+p*SpecHalfWidth+:SpecHalfWidth] = spec_fits_half(r0) ?
        r0[SpecHalfWidth-1:0] : r1[SpecHalfWidth-1:0];
  end
  return image;
endfunction

// ===========================================================================
// ENCODER CHOICE
// ===========================================================================
function automatic bit spec_quarter_fits(spec_block_t z);
  bit fits;
  fits = 1'b1;
  for (int y = 0; y < Side; y++) begin
    for (int x = 0; x < Side; x++) begin
      if (spec_quarter_slot(y * Side + x))
        fits &= spec_fits_quarter(spec_quarter_residual(z, x, y));
    end
  end
  return fits;
endfunction

function automatic spec_image_t spec_quarter_image(spec_block_t z);
  spec_image_t image;
  spec_plane_t plane;
  plane = spec_quarter_plane(z);
  image = '0;
  image[0+:Width] = plane.a;
  image[Width+:Width] = plane.dx;
  image[2*Width+:Width] = plane.dy;
  for (int y = 0; y < Side; y++) begin
    for (int x = 0; x < Side; x++) begin
      if (spec_quarter_slot(y * Side + x)) begin
        spec_value_t e;
        e = spec_quarter_residual(z, x, y);
        image[3*Width+(y*Side+x)*SpecQuarterWidth+:SpecQuarterWidth] = e[SpecQuarterWidth-1:0];
      end
    end
  end
  return image;
endfunction

function automatic spec_code_t spec_encode(spec_block_t z);
  spec_code_t code;
  int pair;
  pair = spec_half_pair(z);
  if (spec_quarter_fits(z)) begin
    code.state = BLK_QUARTER;
    code.image = spec_quarter_image(z);
  end else if (pair < 6) begin
    code.state = BLK_HALF;
    code.image = spec_half_image(z, pair);
  end else begin
    code.state = BLK_RAW;
    code.image = z;
  end
  return code;
endfunction

// ===========================================================================
// DECODE
// ===========================================================================
function automatic spec_block_t spec_decode(blk_state_e state, spec_image_t image);
  spec_block_t z;
  if (state == BLK_QUARTER) begin
    spec_plane_t plane;
    logic [SpecCount-1:0][Width-1:0] e;
    plane.a  = image[0+:Width];
    plane.dx = image[Width+:Width];
    plane.dy = image[2*Width+:Width];
    for (int p = 0; p < SpecCount; p++) begin
      e[p] = spec_quarter_slot(p) ?
          spec_widen_quarter(image[3*Width+p*SpecQuarterWidth+:SpecQuarterWidth]) : '0;
    end
    z = spec_closed_form(plane, e);
  end else if (state == BLK_HALF) begin
    spec_plane_t side0, side1;
    side0.a  = image[0+:Width];
    side0.dx = image[Width+:Width];
    side0.dy = image[2*Width+:Width];
    side1.a  = image[3*Width+:Width];
    side1.dx = image[4*Width+:Width];
    side1.dy = image[5*Width+:Width];
    for (int p = 0; p < SpecCount; p++) begin
      z[p] = spec_plane_at(image[SpecMaskBase+p] ? side1 : side0, p % Side, p / Side) +
          spec_widen_half(image[SpecHalfBase+p*SpecHalfWidth+:SpecHalfWidth]);
    end
  end else begin
    z = image;
  end
  return z;
endfunction

// verilator lint_on UNUSEDSIGNAL
