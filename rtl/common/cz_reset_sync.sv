// Reset synchronizer: asynchronous assertion, synchronous release.
module cz_reset_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic test_mode_i,
    output logic rst_no
);
  `include "cz_assert.svh"

  logic [Stages-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stage_q <= '0;
    else stage_q <= {stage_q[Stages-2:0], 1'b1};
  end

  // The pin gates the output too, so reset reaches the block at once even when
  // the pin starts low without an edge. Scan bypass keeps it controllable.
  assign rst_no = test_mode_i ? rst_ni : (rst_ni && stage_q[Stages-1]);

  `CZ_ASSERT_INIT(reset_sync_two_stages, Stages >= 2)

endmodule
