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
    cz_ddpcm_tb_pkg::report_verdict(done_full && done_small, failures_full, failures_small,
                                    checked_full, checked_small);
    $finish;
  end
endmodule

// Decode of encode, checked on every block each encoder sends
bind cz_ddpcm_enc cz_ddpcm_check #(
    .Side (Side),
    .Width(Width)
) u_check (
    .clk_i,
    .rst_ni,
    .in_valid_i,
    .in_ready_i (in_ready_o),
    .in_block_i,
    .out_valid_i(out_valid_o),
    .out_ready_i,
    .out_state_i(out_state_o),
    .out_data_i (out_data_o),
    .out_min_i  (out_min_o),
    .out_max_i  (out_max_o)
);
