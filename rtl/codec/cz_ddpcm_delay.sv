// Data delay line that moves with the pipeline enable.
module cz_ddpcm_delay #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 1
) (
    input  logic             clk_i,
    input  logic             enable_i,
    input  logic [Width-1:0] data_i,
    output logic [Width-1:0] data_o
);

  if (Depth == 0) begin : g_wire
    logic unused_control;
    assign unused_control = clk_i ^ enable_i;
    assign data_o = data_i;
  end else begin : g_regs
    logic [Depth-1:0][Width-1:0] stage_q;

    always_ff @(posedge clk_i) begin
      if (enable_i) begin
        stage_q[0] <= data_i;
        for (int s = 1; s < Depth; s++) stage_q[s] <= stage_q[s-1];
      end
    end

    assign data_o = stage_q[Depth-1];
  end

endmodule
