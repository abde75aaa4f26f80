# DDPCM codec at Side 4, Width 16 and Width 36 (see the codec microarchitecture note).
FORMAL_RUNS += $(addprefix ddpcm/cz_ddpcm.sby:,flow bounds order identity_raw cover \
  format_quarter format_closed format_raw format_half_0 format_half_1 format_half_2 \
  format_half_3 format_half_4 format_half_5 encode_quarter decode_quarter decode_half)
