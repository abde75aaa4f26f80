[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D CZ_NO_ASSERT --blackboxed-module cz_tile_decoder -I . cz_pkg.sv cz_ram_1r1w.sv cz_fifo.sv cz_ddpcm_pkg.sv cz_ddpcm_delay.sv cz_ddpcm_flow.sv cz_ddpcm_minmax.sv cz_ddpcm_dec_corr.sv cz_ddpcm_dec.sv cz_tile_pkg.sv cz_tile_decoder.sv cz_tile_fill.sv cz_tile_fill_gate.sv --top cz_tile_fill --top cz_tile_fill_gate

# DECODER CUT
# Its outputs become inputs shared by both copies, its inputs become outputs.
select -assert-count 2 t:cz_tile_decoder
expose -evert t:cz_tile_decoder
select -assert-none t:cz_tile_decoder

# RESET STATE
proc
opt_clean
memory -nomap
memory_map
opt_dff -nodffe -nosdff
opt_clean
setundef -undriven -zero
# Reset is held through the one simulated clock, so the written state is the
# reset state.
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -zinit -w cz_tile_fill
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -zinit -w cz_tile_fill_gate
setundef -init -zero
async2sync

# MATCH BY NAME
equiv_make -blacklist blacklist cz_tile_fill cz_tile_fill_gate cz_tile_fill_equiv
hierarchy -top cz_tile_fill_equiv
select -assert-none w:it_s_q
select -assert-count 1 w:it_s_q_gate
select -assert-count 1 w:cur_s
select -assert-none w:it_s_q_gate t:$equiv %ci1:+[B] %i

# outputs and decoder inputs
select -assert-count 43 w:*_o_gate w:u_decoder.*_o_gate %d w:u_decoder.*_i_gate %u w:u_decoder.rst_ni_gate %u
select -assert-none w:*_o_gate w:u_decoder.*_o_gate %d w:u_decoder.*_i_gate %u w:u_decoder.rst_ni_gate %u t:$equiv %ci1:+[B] %d

# registers
select -assert-count 70 w:*_q_gate w:queue_q*_gate %u w:it_s_q_gate %d
select -assert-none w:*_q_gate w:queue_q*_gate %u w:it_s_q_gate %d t:$equiv %ci1:+[B] %d

# CHECKS
# Each matched bit is asserted equal and passes the gold value on. Logic that
# is the same in both copies then merges, so only the beat position is left
# for the solver.
techmap -map equiv_assert.v t:$equiv
select -assert-none t:$equiv
opt -fast
opt_merge
opt_clean
opt -fast
select -assert-count 1 t:$eqx %ci1:+[B] w:cur_s_gate %i
select -assert-min 1 t:$assert

[file blacklist]
it_s_q

[file equiv_assert.v]
(* techmap_celltype = "$equiv" *)
module equiv_assert (
    input  A,
    input  B,
    output Y
);
  wire same;
  assign Y = A;
  \$eqx #(.A_SIGNED(0), .B_SIGNED(0), .A_WIDTH(1), .B_WIDTH(1), .Y_WIDTH(1)) compare (.A(A), .B(B), .Y(same));
  \$assert check (.A(same), .EN(1'b1));
endmodule

[files]
gold/rtl/common/cz_assert.svh
gold/rtl/pkg/cz_pkg.sv
gold/rtl/common/cz_ram_1r1w.sv
gold/rtl/common/cz_fifo.sv
gold/rtl/codec/cz_ddpcm_pkg.sv
gold/rtl/codec/cz_ddpcm_delay.sv
gold/rtl/codec/cz_ddpcm_flow.sv
gold/rtl/codec/cz_ddpcm_minmax.sv
gold/rtl/codec/cz_ddpcm_dec_corr.sv
gold/rtl/codec/cz_ddpcm_dec.sv
gold/rtl/tile/cz_tile_pkg.sv
gold/rtl/tile/cz_tile_decoder.sv
gold/rtl/tile/cz_tile_fill.sv
cz_tile_fill_gate.sv
