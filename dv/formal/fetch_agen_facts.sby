# mdp_fetch_agen: the facts of the pitch product that the proofs of the walk
# use, at reduced size and at full widths, and the generator's row offset

[tasks]
arith
sums: full yices
steps: full yices
ordered: full
exact: full yices
follows: full yices
range: full
offset: yices

[options]
mode prove
arith: depth 1
full: depth 1
offset: depth 3

[engines]
yices: smtbmc yices
~yices: smtbmc bitwuzla

[script]
read_slang --ignore-assertions mdp_pkg.sv mdp_fetch_agen.sv --top mdp_fetch_agen -G CHROMA=0
arith: read_slang mdp_pkg.sv formal_fetch_agen.sv --top formal_fetch_agen -G CHROMA=0 -G PITCH_LIMIT=1024 -G ROW_LIMIT=16 -G ARITH=1
full: read_slang mdp_pkg.sv formal_fetch_agen.sv --top formal_fetch_agen -G CHROMA=0 -G ARITH=1
offset: read_slang mdp_pkg.sv formal_fetch_agen.sv --top formal_fetch_agen -G CHROMA=0 -G OFFSET=1
prep -flatten -top formal_fetch_agen
# Case tables become ROMs, whose contents induction would leave free
memory_map -rom-only
# The walk at reduced size uses four of the facts, and each task at full
# widths proves one. The order of two products follows from their sum and
# range, which the tasks sums and range prove, so the task ordered takes them
# as given and leaves the products free.
arith: chformal -remove */follows_hold */range_hold
sums: chformal -remove */steps_hold */ordered_hold */exact_hold */follows_hold */range_hold
steps: chformal -remove */sums_hold */ordered_hold */exact_hold */follows_hold */range_hold
ordered: chformal -assert2assume */sums_hold */range_hold
ordered: chformal -remove */steps_hold */exact_hold */follows_hold
ordered: cutpoint t:$mul
exact: chformal -remove */sums_hold */steps_hold */ordered_hold */follows_hold */range_hold
follows: chformal -remove */sums_hold */steps_hold */ordered_hold */exact_hold */range_hold
range: chformal -remove */sums_hold */steps_hold */ordered_hold */exact_hold */follows_hold
# The row offset against the generator's own first row and pitch
offset: delete -port w:i_state_*
offset: connect -set i_state_row_first u_agen.row_first_r
offset: connect -set i_state_pitch u_agen.pitch_r
offset: connect -set i_state_row_offset u_agen.row_offset_r

[files]
../../rtl/mdp_pkg.sv
../../rtl/mdp_fetch_agen.sv
../../dv/formal/formal_fetch_agen.sv
