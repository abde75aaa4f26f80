// Unit testbench of the DDPCM encoder at the product size and at the smallest size.
module tb_cz_ddpcm_enc;
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic done_full;
  logic done_small;
  int unsigned failures_full;
  int unsigned failures_small;
  longint unsigned checked_full;
  longint unsigned checked_small;

  tb_cz_ddpcm_enc_bench #(
      .Side  (8),
      .Width (32),
      .Blocks(3000),
      .Seed  (11)
  ) full (
      .clk     (clk),
      .done    (done_full),
      .failures(failures_full),
      .checked (checked_full)
  );

  tb_cz_ddpcm_enc_bench #(
      .Side  (4),
      .Width (16),
      .Blocks(3000),
      .Seed  (12)
  ) reduced (
      .clk     (clk),
      .done    (done_small),
      .failures(failures_small),
      .checked (checked_small)
  );

  initial begin
    fork
      wait (done_full && done_small);
      #20_000_000;
    join_any
    if (!(done_full && done_small)) $display("TEST FAILED: time-out");
    else if (failures_full + failures_small != 0 || checked_full == 0 || checked_small == 0)
      $display(
          "TEST FAILED: %0d and %0d failures, %0d and %0d blocks checked",
          failures_full,
          failures_small,
          checked_full,
          checked_small
      );
    else $display("TEST PASSED");
    $finish;
  end
endmodule
