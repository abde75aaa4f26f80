// Simulation model of the ASAP7 fakeram7_64x256 single-port SRAM macro.
module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  localparam int unsigned Words = 64;

  logic [255:0] mem_q[Words];

  // The output changes only on a read and holds through write and idle cycles.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) mem_q[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem_q[addr_in];
  end

endmodule
