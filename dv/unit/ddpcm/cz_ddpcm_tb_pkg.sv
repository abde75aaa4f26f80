package cz_ddpcm_tb_pkg;
  import cz_pkg::*;
  import cz_model_pkg::*;

  typedef cz_ddpcm_model::value_t value_t;
  typedef cz_ddpcm_model::image_t image_t;

  typedef enum int {
    KindPlane,
    KindRoundedPlane,
    KindEdge,
    KindCornerEdge,
    KindFloatZero,
    KindFloatBinade,
    KindFloatInfinity,
    KindFlat,
    KindWrap,
    KindNoise,
    KindQuarterLimit,
    KindHalfLimit,
    KindBadCorners,
    KindOutlier,
    KindCount
  } kind_e;

  class cz_ddpcm_stimulus;
    cz_ddpcm_model codec;
    int unsigned   side;
    int unsigned   width;

    function new(cz_ddpcm_model codec);
      this.codec = codec;
      side = codec.side;
      width = codec.width;
    endfunction

    // ===========================================================================
    // HELPERS
    // ===========================================================================
    function longint unsigned random_bits(int unsigned bits);
      longint unsigned value;
      value = {$urandom, $urandom};
      if (bits >= 64) return value;
      return value & ((longint'(1) << bits) - 1);
    endfunction

    function value_t random_value();
      return value_t'(random_bits(width));
    endfunction

    function real uniform(real low, real high);
      return low + (high - low) * (real'($urandom) / 4294967296.0);
    endfunction

    // Step of a plane: small, medium or any value
    function value_t random_step();
      case ($urandom_range(
          0, 3
      ))
        0: return codec.wrap(longint'($urandom_range(0, 8)) - 4);
        1: return codec.wrap(longint'($urandom_range(0, 2000)) - 1000);
        2: return codec.wrap(longint'(random_bits(width - 4)) - (longint'(1) << (width - 5)));
        default: return random_value();
      endcase
    endfunction

    // Order of a D32F value, the W = 32 case only
    function value_t float_order(real value);
      return value_t'(depth_order(depth_canon(cz_raster::float_bits(value), FMT_D32F), FMT_D32F));
    endfunction

    function real real_plane(real anchor, real step_x, real step_y, int unsigned p);
      return anchor + step_x * real'(p % side) + step_y * real'(p / side);
    endfunction

    // Random straight line through the block, side of each sample
    function void random_line(output bit mask[], input bit near_corner);
      real point_x;
      real point_y;
      real angle;
      real normal_x;
      real normal_y;
      real distance;
      real rotated_x;
      real rotated_y;
      mask = new[side * side];
      angle = uniform(0.0, 6.2831853);
      normal_x = $cos(angle);
      normal_y = $sin(angle);
      if (near_corner) begin
        point_x = ($urandom_range(0, 1) ? real'(side) - 1.0 : 0.0);
        point_y = ($urandom_range(0, 1) ? real'(side) - 1.0 : 0.0);
        distance = uniform(0.5, 2.5);
        // Normal points from the corner into the block
        normal_x = (point_x == 0.0) ? $sqrt(0.5) : -$sqrt(0.5);
        normal_y = (point_y == 0.0) ? $sqrt(0.5) : -$sqrt(0.5);
        angle = uniform(-0.6, 0.6);
        rotated_x = normal_x * $cos(angle) - normal_y * $sin(angle);
        rotated_y = normal_x * $sin(angle) + normal_y * $cos(angle);
        normal_x = rotated_x;
        normal_y = rotated_y;
      end else begin
        point_x  = uniform(0.0, real'(side) - 1.0);
        point_y  = uniform(0.0, real'(side) - 1.0);
        distance = 0.0;
      end
      for (int unsigned p = 0; p < side * side; p++)
      mask[p] = ((real'(p % side) - point_x) * normal_x + (real'(p / side) - point_y) * normal_y)
          > distance;
    endfunction

    function void plane(output value_t block[], input value_t anchor, value_t step_x,
                        value_t step_y);
      block = new[side * side];
      for (int unsigned p = 0; p < side * side; p++)
      block[p] = codec.plane_value(anchor, step_x, step_y, p % side, p / side);
    endfunction

    // Plane rounded from a real plane with fractional steps
    function void rounded_plane(output value_t block[], input real scale);
      real anchor;
      real step_x;
      real step_y;
      real value;
      real top;
      block = new[side * side];
      top = real'(longint'(1) << width) - 1.0;
      anchor = uniform(0.0, top);
      step_x = uniform(-scale, scale);
      step_y = uniform(-scale, scale);
      for (int unsigned p = 0; p < side * side; p++) begin
        value = real_plane(anchor, step_x, step_y, p);
        if (value < 0.0) value = 0.0;
        if (value > top) value = top;
        block[p] = value_t'(longint'(value));
      end
    endfunction

    // ===========================================================================
    // BLOCKS
    // ===========================================================================
    function void make(kind_e kind, output value_t block[]);
      value_t other[];
      bit mask[];
      image_t image;
      real anchor;
      real step_x;
      real step_y;
      real value;
      int unsigned bits;
      int unsigned split;
      bit vertical;
      longint offset;
      block = new[side * side];
      case (kind)
        KindPlane: plane(block, random_value(), random_step(), random_step());

        KindRoundedPlane:
        rounded_plane(block, real'(longint'(1) << ($urandom_range(1, width - 4))));

        KindEdge, KindCornerEdge: begin
          if ($urandom_range(0, 1)) rounded_plane(block, real'(longint'(1) << (width / 2)));
          else plane(block, random_value(), random_step(), random_step());
          case ($urandom_range(
              0, 2
          ))
            0: plane(other, random_value(), random_step(), random_step());
            1: rounded_plane(other, real'(longint'(1) << (width / 2)));
            default:
            plane(other, value_t'(random_bits(width) | (longint'(1) << (width - 1))), '0, '0);
          endcase
          random_line(mask, kind == KindCornerEdge);
          foreach (block[p]) if (mask[p]) block[p] = other[p];
        end

        KindFloatZero, KindFloatBinade, KindFloatInfinity: begin
          if (width != 32) begin
            rounded_plane(block, 64.0);
            foreach (block[p]) block[p] ^= value_t'(longint'(1) << (width - 1));
          end else begin
            case (kind)
              KindFloatZero: begin
                anchor = uniform(-1.0e-30, 1.0e-30);
                step_x = uniform(-1.0e-31, 1.0e-31);
                step_y = uniform(-1.0e-31, 1.0e-31);
              end
              KindFloatBinade: begin
                anchor = 2.0 ** $urandom_range(0, 20) / 1024.0;
                step_x = anchor * uniform(-0.1, 0.1);
                step_y = anchor * uniform(-0.1, 0.1);
              end
              default: begin
                anchor = 3.4e38 * uniform(0.9, 1.0);
                step_x = uniform(-1.0e37, 1.0e37);
                step_y = uniform(-1.0e37, 1.0e37);
              end
            endcase
            for (int unsigned p = 0; p < side * side; p++) begin
              value = real_plane(anchor, step_x, step_y, p);
              // Overflow rounds to infinity; exact zero crossings stay signed zeros
              block[p] = float_order(value);
            end
          end
        end

        KindFlat: begin
          case ($urandom_range(
              0, 3
          ))
            0: plane(block, '0, '0, '0);
            1: plane(block, value_t'((longint'(1) << width) - 1), '0, '0);
            default: plane(block, random_value(), '0, '0);
          endcase
        end

        KindWrap: begin
          plane(block, random_value(),
                value_t'((longint'(1) << (width - 1)) + longint'($urandom_range(0, 6)) - 3),
                ($urandom_range(0, 1)) ? value_t'(longint'(1) << (width - 1)) : random_value());
        end

        KindNoise: foreach (block[p]) block[p] = random_value();

        // Residuals at and one past the edges of the QUARTER range
        KindQuarterLimit: begin
          image = '0;
          bits  = codec.quarter_bits;
          cz_ddpcm_model::put_field(image, 0, width, random_value());
          cz_ddpcm_model::put_field(image, width, width, random_step());
          cz_ddpcm_model::put_field(image, 2 * width, width, random_step());
          for (int unsigned p = 0; p < side * side; p++) begin
            if (p == 0 || p == 1 || p == side) continue;
            cz_ddpcm_model::put_field(
                image, 3 * width + p * bits, bits, ($urandom_range(0, 1
                )) ? (longint'(1) << (bits - 1)) : (longint'(1) << (bits - 1)) - 1);
          end
          codec.decode(BLK_QUARTER, image, block);
          if ($urandom_range(0, 1))
            block[$urandom_range(0, side*side-1)] += ($urandom_range(0, 1)) ? 1 : -1;
        end

        // Corner planes of two sides with residuals at the edges of the HALF range
        KindHalfLimit: begin
          bits = codec.half_bits;
          random_line(mask, $urandom_range(0, 1));
          plane(block, random_value(), random_step(), random_step());
          plane(other, random_value(), random_step(), random_step());
          foreach (block[p]) begin
            if (mask[p]) block[p] = other[p];
            if (p == 0 || p == side - 1 || p == side * (side - 1) || p == side * side - 1) continue;
            if (p == 1 || p == side || p == 2 * side - 2 || p == 2 * side - 1) continue;
            if (p == side * (side - 2) || p == side * (side - 2) + side - 1) continue;
            if (p == side * (side - 1) + 1 || p == side * side - 2) continue;
            case ($urandom_range(
                0, 3
            ))
              0: block[p] += value_t'(longint'(1) << (bits - 1)) - 1;
              1: block[p] -= value_t'(longint'(1) << (bits - 1));
              2: block[p] += value_t'(longint'(1) << (bits - 1));
              default: ;
            endcase
            block[p] = codec.wrap(longint'(block[p]));
          end
        end

        // Two planes split along a row or a column, with the step neighbours of the two
        // corners on one border moved as far as HALF residuals allow, so that only the
        // corner pairs (1, 3) or (2, 3) cover the block
        KindBadCorners: begin
          bits = codec.half_bits;
          plane(block, random_value(), random_step(), random_step());
          plane(other, random_value(), random_step(), random_step());
          split = $urandom_range(1, side - 1);
          vertical = $urandom_range(0, 1);
          foreach (block[p]) if ((vertical ? p % side : p / side) >= split) block[p] = other[p];
          offset = ($urandom_range(0, 1) || bits == 1) ?
              -(longint'(1) << (bits - 1)) : (longint'(1) << (bits - 1)) - 1;
          // Corner 0 always, then corner 2 for a row split and corner 1 for a column split
          block[1] += value_t'(offset);
          block[side] += value_t'(offset);
          if (vertical) begin
            block[side-2] += value_t'(offset);
            block[2*side-1] += value_t'(offset);
          end else begin
            block[side*(side-1)+1] += value_t'(offset);
            block[side*(side-2)] += value_t'(offset);
          end
        end

        // One sample of a plane moved to the edge of the HALF range or one past it.
        // Two planes hold every such block, but the corner planes do so only inside the
        // range, so the specification writes the others RAW.
        KindOutlier: begin
          bits = codec.half_bits;
          plane(block, random_value(), random_step(), random_step());
          split = $urandom_range(side + 1, side * (side - 1) - 2);
          case ($urandom_range(
              0, 3
          ))
            0: offset = (longint'(1) << (bits - 1)) - 1;
            1: offset = -(longint'(1) << (bits - 1));
            2: offset = longint'(1) << (bits - 1);
            default: offset = -(longint'(1) << (bits - 1)) - 1;
          endcase
          block[split] += value_t'(offset);
        end

        default: foreach (block[p]) block[p] = random_value();
      endcase
      foreach (block[p]) block[p] = codec.wrap(longint'(block[p]));
    endfunction

  endclass

  // Verdict of a unit testbench over its full-size and reduced benches
  function automatic void report_verdict(bit done, int unsigned failures_full,
                                         int unsigned failures_small, longint unsigned checked_full,
                                         longint unsigned checked_small);
    if (!done) $display("TEST FAILED: time-out");
    else if (failures_full + failures_small != 0 || checked_full == 0 || checked_small == 0)
      $display(
          "TEST FAILED: %0d and %0d failures, %0d and %0d blocks checked",
          failures_full,
          failures_small,
          checked_full,
          checked_small
      );
    else $display("TEST PASSED");
  endfunction

endpackage
