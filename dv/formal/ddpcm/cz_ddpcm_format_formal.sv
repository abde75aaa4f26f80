// Decode of the specified encoding is the identity, on the format rules alone.
module cz_ddpcm_format_formal
  import cz_pkg::*;
#(
    parameter int unsigned Side  = 4,
    parameter int unsigned Width = 36,
    parameter int unsigned Lemma = 0,   // 0 QUARTER, 1 closed form, 2 HALF, 3 RAW
    parameter int unsigned Pair  = 0    // HALF: the corner pair
) (
    input logic clk_i
);
  `include "cz_ddpcm_spec.svh"

  // ===========================================================================
  // FREE VALUES
  // ===========================================================================
  // Registers without reset that hold their value start at any value and
  // give the solver one variable per sample, which keeps its arithmetic
  // rewriting on whole words.
  spec_block_t block_i;
  spec_value_t anchor_i, step_x_i, step_y_i;
  logic [SpecCount-1:0][Width-1:0] residual_i;  // low kQ bits used

  for (genvar p = 0; p < SpecCount; p++) begin : g_free
    spec_value_t sample_q, residual_q;

    always_ff @(posedge clk_i) begin
      sample_q   <= sample_q;
      residual_q <= residual_q;
    end

    assign block_i[p] = sample_q;
    assign residual_i[p] = residual_q;
  end

  spec_value_t anchor_q, step_x_q, step_y_q;

  always_ff @(posedge clk_i) begin
    anchor_q <= anchor_q;
    step_x_q <= step_x_q;
    step_y_q <= step_y_q;
  end

  assign anchor_i = anchor_q;
  assign step_x_i = step_x_q;
  assign step_y_i = step_y_q;

  spec_plane_t plane;
  logic [SpecCount-1:0][Width-1:0] narrow, wide;
  spec_block_t shaped;
  spec_image_t shaped_image;
  spec_code_t  code;

  // ===========================================================================
  // QUARTER BLOCKS BY THEIR FIELDS
  // ===========================================================================
  // Every block whose residuals fit kQ bits is the closed form of its own
  // plane and residuals, so these blocks are exactly the QUARTER blocks.
  always_comb begin
    plane = '{a: anchor_i, dx: step_x_i, dy: step_y_i};
    shaped_image = '0;
    shaped_image[0+:Width] = anchor_i;
    shaped_image[Width+:Width] = step_x_i;
    shaped_image[2*Width+:Width] = step_y_i;
    for (int p = 0; p < SpecCount; p++) begin
      narrow[p] = '0;
      if (spec_quarter_slot(p)) begin
        narrow[p] = spec_widen_quarter(residual_i[p][SpecQuarterWidth-1:0]);
        shaped_image[3*Width+p*SpecQuarterWidth+:SpecQuarterWidth] =
            residual_i[p][SpecQuarterWidth-1:0];
      end
    end
    shaped = spec_closed_form(plane, narrow);
  end

  // Full-width residuals of any block
  always_comb begin
    for (int p = 0; p < SpecCount; p++) begin
      wide[p] = spec_quarter_slot(p) ? spec_quarter_residual(block_i, p % Side, p / Side) : '0;
    end
  end

  assign code = spec_encode(Lemma == 0 ? shaped : block_i);

  // One HALF sample per cycle, so each check is small and the solver keeps
  // the samples already proved as facts. A sample's decoded value depends on
  // its own side and residual only, so the sample needs only its own cover.
  logic [$clog2(SpecCount)-1:0] checked_q = '0;
  spec_block_t half_decoded;

  always_ff @(posedge clk_i) checked_q <= checked_q + 1'b1;

  assign half_decoded = spec_decode(BLK_HALF, spec_half_image(block_i, Pair));

  // ===========================================================================
  // PROPERTIES
  // ===========================================================================
  always_comb begin
    case (Lemma)
      0: begin
        assert (code.state == BLK_QUARTER);
        assert (code.image == shaped_image);
        assert (spec_decode(BLK_QUARTER, shaped_image) == shaped);
      end
      1: assert (spec_closed_form(spec_quarter_plane(block_i), wide) == block_i);
      2: begin
        for (int p = 0; p < SpecCount; p++) begin
          if (checked_q == p) begin
            assume (spec_pair_covers_sample(block_i, Pair, p));
            assert (half_decoded[p] == block_i[p]);
          end
        end
      end
      default: begin
        assume (code.state == BLK_RAW);
        assert (spec_decode(BLK_RAW, code.image) == block_i);
      end
    endcase
  end

endmodule
