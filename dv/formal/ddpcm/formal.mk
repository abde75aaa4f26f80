# DDPCM codec at Side 4, Width 16, 32 and 36 (see the codec microarchitecture note).
FORMAL_RUNS += $(addprefix ddpcm/cz_ddpcm.sby:,flow bounds order identity_raw cover \
  format_quarter format_closed format_raw format_half_0 format_half_1 format_half_2 \
  format_half_3 format_half_4 format_half_5 encode_quarter decode_quarter decode_half)
# HALF encoder and decoder by assume-guarantee, one block at Width 36
FORMAL_RUNS += $(addprefix ddpcm/cz_ddpcm.sby:,half_corner_0 half_corner_1 half_corner_2 \
  half_corner_3 half_quarter_fits half_bridge half_pair_0 half_pair_1 half_pair_2 half_pair_3 \
  half_pair_4 half_pair_5 decode_half_staged decode_half_bridge decode_half_rules)
# HALF decode of encode, joining the guarantees above with format_half_<k>
FORMAL_RUNS += $(addprefix ddpcm/cz_ddpcm.sby:,identity_half_0 identity_half_1 identity_half_2 \
  identity_half_3 identity_half_4 identity_half_5)
# QUARTER decode of encode by assume-guarantee, one block at Width 32
FORMAL_RUNS += $(addprefix ddpcm/cz_ddpcm.sby:,quarter_fields quarter_bridge quarter_choice \
  quarter_format_fields quarter_format decode_quarter_staged decode_quarter_rules identity_quarter)
