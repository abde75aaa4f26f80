[tasks]
flow
bounds
order
identity_raw
identity
cover
format_quarter
format_closed
format_half_0
format_half_1
format_half_2
format_half_3
format_half_4
format_half_5
format_raw
encode_quarter
encode_half
decode_quarter
decode_half
half_corner_0
half_corner_1
half_corner_2
half_corner_3
half_quarter_fits
half_bridge
half_pair_0
half_pair_1
half_pair_2
half_pair_3
half_pair_4
half_pair_5
decode_half_staged
decode_half_bridge
decode_half_rules
identity_half_0
identity_half_1
identity_half_2
identity_half_3
identity_half_4
identity_half_5
quarter_fields
quarter_bridge
quarter_choice
quarter_format_fields
quarter_format
decode_quarter_staged
decode_quarter_rules
identity_quarter

[options]
flow: mode prove
bounds: mode prove
bounds: depth 8
order: mode bmc
order: depth 31
identity_raw: mode bmc
identity_raw: depth 26
identity: mode bmc
identity: depth 26
cover: mode cover
cover: depth 30
format_quarter: mode bmc
format_quarter: depth 1
format_closed: mode bmc
format_closed: depth 1
format_half_0: mode bmc
format_half_0: depth 16
format_half_1: mode bmc
format_half_1: depth 16
format_half_2: mode bmc
format_half_2: depth 16
format_half_3: mode bmc
format_half_3: depth 16
format_half_4: mode bmc
format_half_4: depth 16
format_half_5: mode bmc
format_half_5: depth 16
format_raw: mode bmc
format_raw: depth 1
encode_quarter: mode bmc
encode_quarter: depth 32
encode_half: mode bmc
encode_half: depth 32
decode_quarter: mode bmc
decode_quarter: depth 31
decode_half: mode bmc
decode_half: depth 31
# HALF encoder by assume-guarantee (cz_ddpcm_enc_half_formal). The one block
# is taken in cycle 2 and enters the skid buffer in cycle 6, and its
# candidates are checked in cycles 7 to 24, one sample per cycle and then all
# at once. Every check is tied to a fixed cycle of that block, and the
# harness asserts that the last one is reached, so depth 25 (cycles 0 to 24)
# holds every check. The corner and QUARTER fit tasks prove the candidate
# registers against a staged form of the rules. half_bridge cuts those
# registers, assumes the staged form and proves the rules' form.
# half_pair_<k> cuts them too, assumes the rules' form in cycle 24 and proves
# the state and image of every HALF block whose first covering pair is k.
half_corner_0: mode bmc
half_corner_0: depth 25
half_corner_1: mode bmc
half_corner_1: depth 25
half_corner_2: mode bmc
half_corner_2: depth 25
half_corner_3: mode bmc
half_corner_3: depth 25
half_quarter_fits: mode bmc
half_quarter_fits: depth 25
half_bridge: mode bmc
half_bridge: depth 25
half_pair_0: mode bmc
half_pair_0: depth 25
half_pair_1: mode bmc
half_pair_1: depth 25
half_pair_2: mode bmc
half_pair_2: depth 25
half_pair_3: mode bmc
half_pair_3: depth 25
half_pair_4: mode bmc
half_pair_4: depth 25
half_pair_5: mode bmc
half_pair_5: depth 25
# HALF decode of encode by assume-guarantee in the same harness. The encoder's
# output reaches the decoder in cycle 7 and the decoded block is checked in
# cycle 15. decode_half_staged cuts the encoder's output, so the image is
# free, and proves the decoder against a staged form of the decode rules.
# decode_half_bridge cuts the decoded block as well, assumes the staged form
# and proves the rules' form.
#
# identity_half_<k> joins the guarantees. It cuts out_state and out_data (the
# encoder's image), dec_block (the decoder's output) and expected (the rules'
# HALF image of the block, which the rules' decode of that image also reads),
# and for blocks that are not QUARTER and whose first covering pair is k it
# assumes exactly what these tasks assert, over the same signals:
#   cycle 24  choice_ok   half_pair_<k> asserts it in cycle 24, held image
#                         and state against expected
#   cycle 24  format_ok   format_half_<k> asserts it for every block, one
#                         sample per step under the cover of the samples so far:
#                         spec_decode(BLK_HALF, spec_half_image(block, k))
#   cycle 31  decoded_ok  decode_half_rules asserts it in cycle 31, all samples
#                         at once, when the taken state is HALF from cycle 8
# and asserts in cycle 31 that the decoded block is the block. The chains
# behind half_pair_<k> (half_corner_*, half_quarter_fits, half_bridge) and
# decode_half_rules (decode_half_staged, decode_half_bridge) are listed above.
# The cut comes before prep, because opt folds the inverted side bit of
# spec_half_image into the decode's select and bypasses expected. bitwuzla runs
# without the incremental mode, where it left the final check open, and
# without the assumption pre-check, which must find an image that decodes to
# a covered block in every step from cycle 24 and tripled the run time. A
# copy that compares against the block plus one fails at cycle 31, so the
# assumptions can be met. Depth 32 holds cycle 31.
decode_half_staged: mode bmc
decode_half_staged: depth 16
decode_half_bridge: mode bmc
decode_half_bridge: depth 32
decode_half_rules: mode bmc
decode_half_rules: depth 32
identity_half_0: mode bmc
identity_half_0: depth 32
identity_half_1: mode bmc
identity_half_1: depth 32
identity_half_2: mode bmc
identity_half_2: depth 32
identity_half_3: mode bmc
identity_half_3: depth 32
identity_half_4: mode bmc
identity_half_4: depth 32
identity_half_5: mode bmc
identity_half_5: depth 32
# QUARTER decode of encode by assume-guarantee (cz_ddpcm_quarter_formal) at
# Width 32, the smallest width with 2-bit QUARTER residuals at Side 4. The
# block is taken in cycle 2, its QUARTER registers are read in cycle 6 and
# checked against a staged form and then the rules in cycles 7 to 24, one
# sample per cycle and then all at once. quarter_choice cuts those registers
# and proves the state and image in cycle 24. quarter_format_fields proves
# the words of the rules' image against the block in every cycle, and
# quarter_format cuts those words and proves the rules' decode of the image.
# The decoder takes the image in cycle 7, decode_quarter_staged cuts the
# encoder's output and proves the decoder's stage registers and output
# against a staged decode, and decode_quarter_rules proves the rules' decode
# from it in cycles 15 to 30, one sample per cycle. identity_quarter cuts
# out_state, out_data, dec_block and expected, assumes choice_ok and
# format_ok in cycle 24 and decoded_ok in cycles 15 to 30 as those tasks
# assert them, and proves in cycle 31 that the decoded block is the block.
# yices substitutes the cut words of quarter_format only when the checks
# carry no condition, so those two tasks check in every cycle.
quarter_fields: mode bmc
quarter_fields: depth 25
quarter_bridge: mode bmc
quarter_bridge: depth 25
quarter_choice: mode bmc
quarter_choice: depth 25
quarter_format_fields: mode bmc
quarter_format_fields: depth 25
quarter_format: mode bmc
quarter_format: depth 25
decode_quarter_staged: mode bmc
decode_quarter_staged: depth 16
decode_quarter_rules: mode bmc
decode_quarter_rules: depth 31
identity_quarter: mode bmc
identity_quarter: depth 32
vcd off

[engines]
flow: abc pdr
bounds: smtbmc bitwuzla
order: smtbmc bitwuzla
identity_raw: smtbmc bitwuzla
identity: smtbmc bitwuzla
cover: smtbmc bitwuzla
format_quarter: smtbmc yices -- --noincr
format_closed: smtbmc yices -- --noincr
format_half_0: smtbmc bitwuzla -- --noincr
format_half_1: smtbmc bitwuzla -- --noincr
format_half_2: smtbmc bitwuzla -- --noincr
format_half_3: smtbmc bitwuzla -- --noincr
format_half_4: smtbmc bitwuzla -- --noincr
format_half_5: smtbmc bitwuzla -- --noincr
format_raw: smtbmc bitwuzla -- --noincr
encode_quarter: smtbmc yices -- --noincr
encode_half: smtbmc bitwuzla -- --noincr
decode_quarter: smtbmc bitwuzla -- --noincr
decode_half: smtbmc bitwuzla -- --noincr
half_corner_0: smtbmc bitwuzla
half_corner_1: smtbmc bitwuzla
half_corner_2: smtbmc bitwuzla
half_corner_3: smtbmc bitwuzla
half_quarter_fits: smtbmc bitwuzla
half_bridge: smtbmc yices -- --noincr
half_pair_0: smtbmc bitwuzla
half_pair_1: smtbmc bitwuzla
half_pair_2: smtbmc bitwuzla
half_pair_3: smtbmc bitwuzla
half_pair_4: smtbmc bitwuzla
half_pair_5: smtbmc bitwuzla
decode_half_staged: smtbmc bitwuzla
decode_half_bridge: smtbmc yices -- --noincr
decode_half_rules: smtbmc bitwuzla
identity_half_0: smtbmc --nopresat bitwuzla -- --noincr
identity_half_1: smtbmc --nopresat bitwuzla -- --noincr
identity_half_2: smtbmc --nopresat bitwuzla -- --noincr
identity_half_3: smtbmc --nopresat bitwuzla -- --noincr
identity_half_4: smtbmc --nopresat bitwuzla -- --noincr
identity_half_5: smtbmc --nopresat bitwuzla -- --noincr
quarter_fields: smtbmc bitwuzla
quarter_bridge: smtbmc yices -- --noincr
quarter_choice: smtbmc bitwuzla
quarter_format_fields: smtbmc bitwuzla
quarter_format: smtbmc yices -- --noincr
decode_quarter_staged: smtbmc bitwuzla
decode_quarter_rules: smtbmc bitwuzla
identity_quarter: smtbmc --nopresat bitwuzla -- --noincr

[script]
flow: read_slang -DSYNTHESIS -I . -G Latency=3 -f files.f --top cz_ddpcm_flow_formal
bounds: read_slang -DSYNTHESIS -I . -G Count=16 -G Width=16 -f files.f --top cz_ddpcm_minmax_formal
order: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=16 -f files.f --top cz_ddpcm_order_formal
identity_raw: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=16 -G FreeValid=0 -G FreeReady=0 -G OnlyState=3 -f files.f --top cz_ddpcm_formal
identity: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=16 -G FreeValid=0 -G FreeReady=0 -f files.f --top cz_ddpcm_formal
cover: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=16 -f files.f --top cz_ddpcm_formal
format_quarter: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=0 -f files.f --top cz_ddpcm_format_formal
format_closed: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=1 -f files.f --top cz_ddpcm_format_formal
format_half_0: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=2 -G Pair=0 -f files.f --top cz_ddpcm_format_formal
format_half_1: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=2 -G Pair=1 -f files.f --top cz_ddpcm_format_formal
format_half_2: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=2 -G Pair=2 -f files.f --top cz_ddpcm_format_formal
format_half_3: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=2 -G Pair=3 -f files.f --top cz_ddpcm_format_formal
format_half_4: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=2 -G Pair=4 -f files.f --top cz_ddpcm_format_formal
format_half_5: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=2 -G Pair=5 -f files.f --top cz_ddpcm_format_formal
format_raw: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=3 -f files.f --top cz_ddpcm_format_formal
encode_quarter: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Bound=6 -G OnlyState=1 -G PinReady=1 -f files.f --top cz_ddpcm_encode_formal
encode_half: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Bound=6 -G OnlyState=2 -G PinReady=1 -f files.f --top cz_ddpcm_encode_formal
decode_quarter: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Bound=8 -G OnlyState=1 -G PinReady=1 -f files.f --top cz_ddpcm_decode_formal
decode_half: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Bound=8 -G OnlyState=2 -G PinReady=1 -f files.f --top cz_ddpcm_decode_formal
half_corner_0: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=0 -f files.f --top cz_ddpcm_enc_half_formal
half_corner_1: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=1 -f files.f --top cz_ddpcm_enc_half_formal
half_corner_2: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=2 -f files.f --top cz_ddpcm_enc_half_formal
half_corner_3: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=3 -f files.f --top cz_ddpcm_enc_half_formal
half_quarter_fits: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=4 -f files.f --top cz_ddpcm_enc_half_formal
half_bridge: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=5 -f files.f --top cz_ddpcm_enc_half_formal
half_pair_0: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=6 -G Pair=0 -f files.f --top cz_ddpcm_enc_half_formal
half_pair_1: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=6 -G Pair=1 -f files.f --top cz_ddpcm_enc_half_formal
half_pair_2: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=6 -G Pair=2 -f files.f --top cz_ddpcm_enc_half_formal
half_pair_3: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=6 -G Pair=3 -f files.f --top cz_ddpcm_enc_half_formal
half_pair_4: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=6 -G Pair=4 -f files.f --top cz_ddpcm_enc_half_formal
half_pair_5: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=6 -G Pair=5 -f files.f --top cz_ddpcm_enc_half_formal
decode_half_staged: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=7 -f files.f --top cz_ddpcm_enc_half_formal
decode_half_bridge: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=8 -f files.f --top cz_ddpcm_enc_half_formal
decode_half_rules: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=9 -f files.f --top cz_ddpcm_enc_half_formal
identity_half_0: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=10 -G Pair=0 -f files.f --top cz_ddpcm_enc_half_formal
identity_half_1: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=10 -G Pair=1 -f files.f --top cz_ddpcm_enc_half_formal
identity_half_2: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=10 -G Pair=2 -f files.f --top cz_ddpcm_enc_half_formal
identity_half_3: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=10 -G Pair=3 -f files.f --top cz_ddpcm_enc_half_formal
identity_half_4: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=10 -G Pair=4 -f files.f --top cz_ddpcm_enc_half_formal
identity_half_5: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=10 -G Pair=5 -f files.f --top cz_ddpcm_enc_half_formal
flow: prep -top cz_ddpcm_flow_formal
bounds: prep -top cz_ddpcm_minmax_formal
order: prep -top cz_ddpcm_order_formal
identity_raw: prep -top cz_ddpcm_formal
identity: prep -top cz_ddpcm_formal
cover: prep -top cz_ddpcm_formal
format_quarter: prep -top cz_ddpcm_format_formal
format_closed: prep -top cz_ddpcm_format_formal
format_half_0: prep -top cz_ddpcm_format_formal
format_half_1: prep -top cz_ddpcm_format_formal
format_half_2: prep -top cz_ddpcm_format_formal
format_half_3: prep -top cz_ddpcm_format_formal
format_half_4: prep -top cz_ddpcm_format_formal
format_half_5: prep -top cz_ddpcm_format_formal
format_raw: prep -top cz_ddpcm_format_formal
encode_quarter: prep -top cz_ddpcm_encode_formal
encode_half: prep -top cz_ddpcm_encode_formal
decode_quarter: prep -top cz_ddpcm_decode_formal
decode_half: prep -top cz_ddpcm_decode_formal
half_corner_0: prep -flatten -top cz_ddpcm_enc_half_formal
half_corner_1: prep -flatten -top cz_ddpcm_enc_half_formal
half_corner_2: prep -flatten -top cz_ddpcm_enc_half_formal
half_corner_3: prep -flatten -top cz_ddpcm_enc_half_formal
half_quarter_fits: prep -flatten -top cz_ddpcm_enc_half_formal
half_bridge: prep -flatten -top cz_ddpcm_enc_half_formal
half_bridge: select -assert-count 6 w:u_enc.u_half.fit w:u_enc.u_half.residual w:u_enc.u_half.plane_a w:u_enc.u_half.plane_dx w:u_enc.u_half.plane_dy w:u_enc.u_quarter.fit_q
half_bridge: cutpoint -noscopeinfo w:u_enc.u_half.fit w:u_enc.u_half.residual w:u_enc.u_half.plane_a w:u_enc.u_half.plane_dx w:u_enc.u_half.plane_dy w:u_enc.u_quarter.fit_q
half_bridge: opt_clean
half_pair_0: prep -flatten -top cz_ddpcm_enc_half_formal
half_pair_0: select -assert-count 6 w:u_enc.u_half.fit w:u_enc.u_half.residual w:u_enc.u_half.plane_a w:u_enc.u_half.plane_dx w:u_enc.u_half.plane_dy w:u_enc.u_quarter.fit_q
half_pair_0: cutpoint -noscopeinfo w:u_enc.u_half.fit w:u_enc.u_half.residual w:u_enc.u_half.plane_a w:u_enc.u_half.plane_dx w:u_enc.u_half.plane_dy w:u_enc.u_quarter.fit_q
half_pair_0: opt_clean
half_pair_1: prep -flatten -top cz_ddpcm_enc_half_formal
half_pair_1: select -assert-count 6 w:u_enc.u_half.fit w:u_enc.u_half.residual w:u_enc.u_half.plane_a w:u_enc.u_half.plane_dx w:u_enc.u_half.plane_dy w:u_enc.u_quarter.fit_q
half_pair_1: cutpoint -noscopeinfo w:u_enc.u_half.fit w:u_enc.u_half.residual w:u_enc.u_half.plane_a w:u_enc.u_half.plane_dx w:u_enc.u_half.plane_dy w:u_enc.u_quarter.fit_q
half_pair_1: opt_clean
half_pair_2: prep -flatten -top cz_ddpcm_enc_half_formal
half_pair_2: select -assert-count 6 w:u_enc.u_half.fit w:u_enc.u_half.residual w:u_enc.u_half.plane_a w:u_enc.u_half.plane_dx w:u_enc.u_half.plane_dy w:u_enc.u_quarter.fit_q
half_pair_2: cutpoint -noscopeinfo w:u_enc.u_half.fit w:u_enc.u_half.residual w:u_enc.u_half.plane_a w:u_enc.u_half.plane_dx w:u_enc.u_half.plane_dy w:u_enc.u_quarter.fit_q
half_pair_2: opt_clean
half_pair_3: prep -flatten -top cz_ddpcm_enc_half_formal
half_pair_3: select -assert-count 6 w:u_enc.u_half.fit w:u_enc.u_half.residual w:u_enc.u_half.plane_a w:u_enc.u_half.plane_dx w:u_enc.u_half.plane_dy w:u_enc.u_quarter.fit_q
half_pair_3: cutpoint -noscopeinfo w:u_enc.u_half.fit w:u_enc.u_half.residual w:u_enc.u_half.plane_a w:u_enc.u_half.plane_dx w:u_enc.u_half.plane_dy w:u_enc.u_quarter.fit_q
half_pair_3: opt_clean
half_pair_4: prep -flatten -top cz_ddpcm_enc_half_formal
half_pair_4: select -assert-count 6 w:u_enc.u_half.fit w:u_enc.u_half.residual w:u_enc.u_half.plane_a w:u_enc.u_half.plane_dx w:u_enc.u_half.plane_dy w:u_enc.u_quarter.fit_q
half_pair_4: cutpoint -noscopeinfo w:u_enc.u_half.fit w:u_enc.u_half.residual w:u_enc.u_half.plane_a w:u_enc.u_half.plane_dx w:u_enc.u_half.plane_dy w:u_enc.u_quarter.fit_q
half_pair_4: opt_clean
half_pair_5: prep -flatten -top cz_ddpcm_enc_half_formal
half_pair_5: select -assert-count 6 w:u_enc.u_half.fit w:u_enc.u_half.residual w:u_enc.u_half.plane_a w:u_enc.u_half.plane_dx w:u_enc.u_half.plane_dy w:u_enc.u_quarter.fit_q
half_pair_5: cutpoint -noscopeinfo w:u_enc.u_half.fit w:u_enc.u_half.residual w:u_enc.u_half.plane_a w:u_enc.u_half.plane_dx w:u_enc.u_half.plane_dy w:u_enc.u_quarter.fit_q
half_pair_5: opt_clean
decode_half_staged: prep -flatten -top cz_ddpcm_enc_half_formal
decode_half_staged: select -assert-count 2 w:out_state w:out_data
decode_half_staged: cutpoint -noscopeinfo w:out_state w:out_data
decode_half_staged: opt_clean
decode_half_bridge: prep -flatten -top cz_ddpcm_enc_half_formal
decode_half_bridge: select -assert-count 3 w:out_state w:out_data w:dec_block
decode_half_bridge: cutpoint -noscopeinfo w:out_state w:out_data w:dec_block
decode_half_bridge: opt_clean
decode_half_rules: prep -flatten -top cz_ddpcm_enc_half_formal
decode_half_rules: select -assert-count 3 w:out_state w:out_data w:dec_block
decode_half_rules: cutpoint -noscopeinfo w:out_state w:out_data w:dec_block
decode_half_rules: opt_clean
identity_half_0: hierarchy -top cz_ddpcm_enc_half_formal
identity_half_0: proc
identity_half_0: flatten
identity_half_0: select -assert-count 4 w:out_state w:out_data w:dec_block w:expected
identity_half_0: cutpoint -noscopeinfo w:out_state w:out_data w:dec_block w:expected
identity_half_0: prep -top cz_ddpcm_enc_half_formal
identity_half_1: hierarchy -top cz_ddpcm_enc_half_formal
identity_half_1: proc
identity_half_1: flatten
identity_half_1: select -assert-count 4 w:out_state w:out_data w:dec_block w:expected
identity_half_1: cutpoint -noscopeinfo w:out_state w:out_data w:dec_block w:expected
identity_half_1: prep -top cz_ddpcm_enc_half_formal
identity_half_2: hierarchy -top cz_ddpcm_enc_half_formal
identity_half_2: proc
identity_half_2: flatten
identity_half_2: select -assert-count 4 w:out_state w:out_data w:dec_block w:expected
identity_half_2: cutpoint -noscopeinfo w:out_state w:out_data w:dec_block w:expected
identity_half_2: prep -top cz_ddpcm_enc_half_formal
identity_half_3: hierarchy -top cz_ddpcm_enc_half_formal
identity_half_3: proc
identity_half_3: flatten
identity_half_3: select -assert-count 4 w:out_state w:out_data w:dec_block w:expected
identity_half_3: cutpoint -noscopeinfo w:out_state w:out_data w:dec_block w:expected
identity_half_3: prep -top cz_ddpcm_enc_half_formal
identity_half_4: hierarchy -top cz_ddpcm_enc_half_formal
identity_half_4: proc
identity_half_4: flatten
identity_half_4: select -assert-count 4 w:out_state w:out_data w:dec_block w:expected
identity_half_4: cutpoint -noscopeinfo w:out_state w:out_data w:dec_block w:expected
identity_half_4: prep -top cz_ddpcm_enc_half_formal
identity_half_5: hierarchy -top cz_ddpcm_enc_half_formal
identity_half_5: proc
identity_half_5: flatten
identity_half_5: select -assert-count 4 w:out_state w:out_data w:dec_block w:expected
identity_half_5: cutpoint -noscopeinfo w:out_state w:out_data w:dec_block w:expected
identity_half_5: prep -top cz_ddpcm_enc_half_formal

quarter_fields: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=32 -G Lemma=0 -f files.f --top cz_ddpcm_quarter_formal
quarter_bridge: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=32 -G Lemma=1 -f files.f --top cz_ddpcm_quarter_formal
quarter_choice: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=32 -G Lemma=2 -f files.f --top cz_ddpcm_quarter_formal
quarter_format_fields: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=32 -G Lemma=3 -f files.f --top cz_ddpcm_quarter_formal
quarter_format: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=32 -G Lemma=4 -f files.f --top cz_ddpcm_quarter_formal
decode_quarter_staged: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=32 -G Lemma=5 -f files.f --top cz_ddpcm_quarter_formal
decode_quarter_rules: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=32 -G Lemma=6 -f files.f --top cz_ddpcm_quarter_formal
identity_quarter: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=32 -G Lemma=7 -f files.f --top cz_ddpcm_quarter_formal
quarter_fields: prep -flatten -top cz_ddpcm_quarter_formal
quarter_bridge: prep -flatten -top cz_ddpcm_quarter_formal
quarter_bridge: select -assert-count 5 w:u_enc.u_quarter.fit_q w:u_enc.u_quarter.field_q w:u_enc.u_quarter.anchor_q w:u_enc.u_quarter.step_x_q w:u_enc.u_quarter.step_y_q
quarter_bridge: cutpoint -noscopeinfo w:u_enc.u_quarter.fit_q w:u_enc.u_quarter.field_q w:u_enc.u_quarter.anchor_q w:u_enc.u_quarter.step_x_q w:u_enc.u_quarter.step_y_q
quarter_bridge: opt_clean
quarter_choice: prep -flatten -top cz_ddpcm_quarter_formal
quarter_choice: select -assert-count 5 w:u_enc.u_quarter.fit_q w:u_enc.u_quarter.field_q w:u_enc.u_quarter.anchor_q w:u_enc.u_quarter.step_x_q w:u_enc.u_quarter.step_y_q
quarter_choice: cutpoint -noscopeinfo w:u_enc.u_quarter.fit_q w:u_enc.u_quarter.field_q w:u_enc.u_quarter.anchor_q w:u_enc.u_quarter.step_x_q w:u_enc.u_quarter.step_y_q
quarter_choice: opt_clean
quarter_format_fields: prep -flatten -top cz_ddpcm_quarter_formal
quarter_format: hierarchy -top cz_ddpcm_quarter_formal
quarter_format: proc
quarter_format: flatten
quarter_format: select -assert-count 19 w:format_anchor w:format_step_x w:format_step_y w:g_format*wide
quarter_format: cutpoint -noscopeinfo w:format_anchor w:format_step_x w:format_step_y w:g_format*wide
quarter_format: prep -top cz_ddpcm_quarter_formal
decode_quarter_staged: prep -flatten -top cz_ddpcm_quarter_formal
decode_quarter_staged: select -assert-count 2 w:out_state w:out_data
decode_quarter_staged: cutpoint -noscopeinfo w:out_state w:out_data
decode_quarter_staged: opt_clean
decode_quarter_rules: prep -flatten -top cz_ddpcm_quarter_formal
decode_quarter_rules: select -assert-count 3 w:out_state w:out_data w:dec_block
decode_quarter_rules: cutpoint -noscopeinfo w:out_state w:out_data w:dec_block
decode_quarter_rules: opt_clean
identity_quarter: hierarchy -top cz_ddpcm_quarter_formal
identity_quarter: proc
identity_quarter: flatten
identity_quarter: select -assert-count 4 w:out_state w:out_data w:dec_block w:expected
identity_quarter: cutpoint -noscopeinfo w:out_state w:out_data w:dec_block w:expected
identity_quarter: prep -top cz_ddpcm_quarter_formal

[files]
files.f
../../../rtl/common/cz_assert.svh
../../../rtl/common/cz_fifo.sv
../../../rtl/pkg/cz_pkg.sv
../../../rtl/codec/cz_ddpcm_pkg.sv
../../../rtl/codec/cz_ddpcm_delay.sv
../../../rtl/codec/cz_ddpcm_flow.sv
../../../rtl/codec/cz_ddpcm_minmax.sv
../../../rtl/codec/cz_ddpcm_enc_quarter.sv
../../../rtl/codec/cz_ddpcm_enc_corner.sv
../../../rtl/codec/cz_ddpcm_enc_half.sv
../../../rtl/codec/cz_ddpcm_enc.sv
../../../rtl/codec/cz_ddpcm_dec_corr.sv
../../../rtl/codec/cz_ddpcm_dec.sv
cz_ddpcm_formal.sv
cz_ddpcm_order_formal.sv
cz_ddpcm_minmax_formal.sv
cz_ddpcm_flow_formal.sv
cz_ddpcm_spec.svh
cz_ddpcm_format_formal.sv
cz_ddpcm_encode_formal.sv
cz_ddpcm_decode_formal.sv
cz_ddpcm_enc_half_formal.sv
cz_ddpcm_quarter_formal.sv
