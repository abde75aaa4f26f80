// Simulation model of the ASAP7 fakeregfile_64x64 register-file macro.
module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);
  localparam int unsigned Words = 64;

  logic [63:0] mem_q[Words];

  always_ff @(posedge wclk) begin
    if (wen_in) mem_q[waddr_in] <= (wdata_in & wmask_in) | (mem_q[waddr_in] & ~wmask_in);
  end

  // A read of the address written on the same edge returns the old word.
  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem_q[raddr_in];
  end

endmodule
