// Unit testbench of the DDPCM decoder at the product size and at the smallest size.
module tb_cz_ddpcm_dec;
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic done_full;
  logic done_small;
  int unsigned failures_full;
  int unsigned failures_small;
  longint unsigned checked_full;
  longint unsigned checked_small;

  tb_cz_ddpcm_dec_bench #(
      .Side  (8),
      .Width (32),
      .Blocks(3000),
      .Seed  (21)
  ) full (
      .clk     (clk),
      .done    (done_full),
      .failures(failures_full),
      .checked (checked_full)
  );

  tb_cz_ddpcm_dec_bench #(
      .Side  (4),
      .Width (16),
      .Blocks(3000),
      .Seed  (22)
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
    cz_ddpcm_tb_pkg::report_verdict(done_full && done_small, failures_full, failures_small,
                                    checked_full, checked_small);
    $finish;
  end
endmodule
